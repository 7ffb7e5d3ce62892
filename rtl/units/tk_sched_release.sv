// Scheduler window table and release commands

module tk_sched_release
  import tk_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             flush,
  input  logic [CYCLE_W-1:0]               now,
  input  logic                             expand_release_query_valid,
  input  logic [CYCLE_W-1:0]               expand_release_query_deadline,
  input  logic [ATTEMPT_W:0]               expand_release_query_count,
  input  logic                             expand_release_gap_valid,
  input  logic [CYCLE_W-1:0]               expand_release_gap_deadline,
  input  logic                             expand_release_gap_seen,
  input  logic                             expand_release_insert_list,
  input  logic                             expand_release_insert_reject,
  input  logic [CARRIER_W-1:0]             expand_release_carrier,
  output logic                             release_expand_overlap,
  output logic                             release_expand_gap_done,
  output logic [CARRIERS-1:0]              release_expand_busy,
  output logic [CARRIERS-1:0]              release_expand_reject_waiting,
  output logic                             release_mem_req,
  output logic [STORE_ADDR_W-1:0]          release_mem_addr,
  input  logic                             mem_release_grant,
  input  tk_attempt_t                      mem_release_attempt,
  output logic                             sched_out_release_valid,
  input  logic                             out_sched_release_ready,
  output logic [CARRIER_W-1:0]             sched_out_release_carrier,
  output logic [ATTEMPT_W-1:0]             sched_out_release_attempt,
  output tk_attempt_t                      sched_out_release_fields,
  output logic                             sched_out_release_last,
  output logic                             sched_out_release_reject,
  output logic [CYCLE_W-1:0]               sched_out_release_cycle,
  input  logic                             out_sched_list_done_valid,
  input  logic [CARRIER_W-1:0]             out_sched_list_done_carrier
);

  // Slot 0 to 3 hold list windows and 4 to 7 rejection windows, by carrier
  localparam int unsigned Slots = 2 * CARRIERS;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned LenW = ATTEMPT_W + 4;
  localparam logic [CYCLE_W-1:0] RecordCycles = RECORD_BEATS;
  localparam logic [CYCLE_W-1:0] ReleaseLead = RELEASE_LEAD;
  localparam logic [CYCLE_W-1:0] OutPrep = OUT_PREP;

  typedef enum logic [2:0] {
    GAP_IDLE,
    GAP_BASE,
    GAP_ADD,
    GAP_COMPARE,
    GAP_SELECT
  } gap_state_e;

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  // Window table
  logic [Slots-1:0] valid_q;
  logic [Slots-1:0][CYCLE_W-1:0] start_q;
  logic [Slots-1:0][CYCLE_W-1:0] end_q;
  logic [Slots-1:0][CYCLE_W-1:0] time_q;
  logic [Slots-1:0][ATTEMPT_W-1:0] attempt_q;
  logic [Slots-1:0][ATTEMPT_W:0] count_q;

  // Admission query
  logic [CYCLE_W-1:0] query_start_q;
  logic [LenW-1:0] query_length_q;
  logic [CYCLE_W-1:0] query_end_q;
  logic [ATTEMPT_W:0] query_count_q;
  logic [Slots-1:0] query_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_start_q <= '0;
      query_length_q <= '0;
      query_end_q <= '0;
      query_count_q <= '0;
      release_expand_overlap <= 1'b0;
    end else begin
      if (expand_release_query_valid) begin
        query_start_q <= expand_release_query_deadline;
        query_length_q <= LenW'({expand_release_query_count, 2'b00})
                          + LenW'(expand_release_query_count);
        query_count_q <= expand_release_query_count;
      end
      query_end_q <= query_start_q + CYCLE_W'(query_length_q);
      release_expand_overlap <= query_hit != '0;
    end
  end

  for (genvar i = 0; i < Slots; i++) begin : g_query
    assign query_hit[i] = valid_q[i] && is_before(query_start_q, end_q[i])
                          && is_before(start_q[i], query_end_q);
  end

  // Gap search for a rejection window
  gap_state_e gap_state_q;
  logic [CYCLE_W-1:0] gap_lead_q;
  logic [CYCLE_W-1:0] gap_deadline_q;
  logic gap_seen_q;
  logic [CYCLE_W-1:0] gap_start_q;
  logic [CYCLE_W-1:0] gap_end_q;
  logic [Slots-1:0] gap_below_end_q;
  logic [Slots-1:0] gap_hit_q;
  logic [CYCLE_W-1:0] gap_jump;

  always_comb begin
    gap_jump = gap_start_q;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (gap_hit_q[i]) begin
        gap_jump = end_q[i];
      end
    end
  end

  assign release_expand_gap_done = gap_state_q == GAP_SELECT && gap_hit_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_state_q <= GAP_IDLE;
      gap_lead_q <= '0;
      gap_deadline_q <= '0;
      gap_seen_q <= 1'b0;
      gap_start_q <= '0;
      gap_end_q <= '0;
      gap_below_end_q <= '0;
      gap_hit_q <= '0;
    end else if (flush) begin
      gap_state_q <= GAP_IDLE;
    end else begin
      case (gap_state_q)
        GAP_IDLE: begin
          if (expand_release_gap_valid) begin
            gap_lead_q <= now + ReleaseLead;
            gap_deadline_q <= expand_release_gap_deadline;
            gap_seen_q <= expand_release_gap_seen;
            gap_state_q <= GAP_BASE;
          end
        end
        GAP_BASE: begin
          gap_start_q <= gap_seen_q && is_before(gap_lead_q, gap_deadline_q) ? gap_deadline_q
                         : gap_lead_q;
          gap_state_q <= GAP_ADD;
        end
        GAP_ADD: begin
          gap_end_q <= gap_start_q + RecordCycles;
          for (int i = 0; i < Slots; i++) begin
            gap_below_end_q[i] <= is_before(gap_start_q, end_q[i]);
          end
          gap_state_q <= GAP_COMPARE;
        end
        GAP_COMPARE: begin
          for (int i = 0; i < Slots; i++) begin
            gap_hit_q[i] <= valid_q[i] && gap_below_end_q[i] && is_before(start_q[i], gap_end_q);
          end
          gap_state_q <= GAP_SELECT;
        end
        GAP_SELECT: begin
          if (gap_hit_q == '0) begin
            gap_state_q <= GAP_IDLE;
          end else begin
            gap_start_q <= gap_jump;
            gap_state_q <= GAP_ADD;
          end
        end
        default: begin
          gap_state_q <= GAP_IDLE;
        end
      endcase
    end
  end

  // Window order by start, registered pairwise
  logic [Slots-1:0][Slots-1:0] earlier_q;
  logic [Slots-1:0] first;
  logic [SlotW-1:0] pick;
  logic pick_valid;
  logic stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      earlier_q <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        for (int j = 0; j < Slots; j++) begin
          earlier_q[i][j] <= i < j ? is_before(start_q[i], start_q[j])
                             : i > j ? !is_before(start_q[j], start_q[i]) : 1'b1;
        end
      end
    end
  end

  always_comb begin
    pick = '0;
    for (int i = 0; i < Slots; i++) begin
      first[i] = valid_q[i];
      for (int j = 0; j < Slots; j++) begin
        if (j != i && valid_q[j] && !earlier_q[i][j]) begin
          first[i] = 1'b0;
        end
      end
    end
    for (int i = Slots - 1; i >= 0; i--) begin
      if (first[i]) begin
        pick = SlotW'(i);
      end
    end
  end

  assign pick_valid = first != '0 && !stale_q;

  // Command preparation
  logic cmd_valid_q;
  logic read_wait_q;
  logic [SlotW-1:0] cmd_slot_q;
  logic [CYCLE_W-1:0] cmd_due_q;
  logic present;
  logic fire;
  logic remove;
  logic insert;
  logic prepare;
  logic pick_reject;
  logic [CARRIER_W-1:0] pick_carrier;

  assign insert = expand_release_insert_list || expand_release_insert_reject;
  assign present = cmd_valid_q && !is_before(now, cmd_due_q);
  assign fire = present && out_sched_release_ready;
  assign remove = fire && sched_out_release_last;
  assign pick_reject = pick[SlotW-1];
  assign pick_carrier = pick[CARRIER_W-1:0];
  assign prepare = !cmd_valid_q && !read_wait_q && pick_valid && !insert;
  assign release_mem_req = prepare && !pick_reject;
  assign release_mem_addr = {pick_carrier, 5'd0} + {1'b0, pick_carrier, 4'd0}
                            + {2'b0, attempt_q[pick]};
  assign sched_out_release_valid = present;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      read_wait_q <= 1'b0;
      cmd_slot_q <= '0;
      cmd_due_q <= '0;
      stale_q <= 1'b0;
      sched_out_release_carrier <= '0;
      sched_out_release_attempt <= '0;
      sched_out_release_fields <= '0;
      sched_out_release_last <= 1'b0;
      sched_out_release_reject <= 1'b0;
      sched_out_release_cycle <= '0;
    end else if (flush) begin
      cmd_valid_q <= 1'b0;
      read_wait_q <= 1'b0;
      stale_q <= 1'b0;
    end else begin
      stale_q <= insert || remove;
      if (fire) begin
        cmd_valid_q <= 1'b0;
      end else if (insert && !present) begin
        cmd_valid_q <= 1'b0;
        read_wait_q <= 1'b0;
      end else if (read_wait_q) begin
        read_wait_q <= 1'b0;
        cmd_valid_q <= 1'b1;
        sched_out_release_fields <= mem_release_attempt;
      end else if (prepare && (pick_reject || mem_release_grant)) begin
        read_wait_q <= !pick_reject;
        cmd_valid_q <= pick_reject;
        cmd_slot_q <= pick;
        cmd_due_q <= time_q[pick] - OutPrep;
        sched_out_release_carrier <= pick_carrier;
        sched_out_release_attempt <= attempt_q[pick];
        sched_out_release_fields <= '0;
        sched_out_release_last <= pick_reject
                                  || {1'b0, attempt_q[pick]} + 1'b1 == count_q[pick];
        sched_out_release_reject <= pick_reject;
        sched_out_release_cycle <= time_q[pick];
      end
    end
  end

  // Table updates
  logic [SlotW-1:0] insert_slot;

  assign insert_slot = {expand_release_insert_reject, expand_release_carrier};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      start_q <= '0;
      end_q <= '0;
      time_q <= '0;
      attempt_q <= '0;
      count_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      if (fire) begin
        if (sched_out_release_last) begin
          valid_q[cmd_slot_q] <= 1'b0;
        end else begin
          time_q[cmd_slot_q] <= time_q[cmd_slot_q] + RecordCycles;
          attempt_q[cmd_slot_q] <= attempt_q[cmd_slot_q] + 1'b1;
        end
      end
      if (expand_release_insert_list) begin
        valid_q[insert_slot] <= 1'b1;
        start_q[insert_slot] <= query_start_q;
        end_q[insert_slot] <= query_end_q;
        time_q[insert_slot] <= query_start_q;
        attempt_q[insert_slot] <= '0;
        count_q[insert_slot] <= query_count_q;
      end else if (expand_release_insert_reject) begin
        valid_q[insert_slot] <= 1'b1;
        start_q[insert_slot] <= gap_start_q;
        end_q[insert_slot] <= gap_end_q;
        time_q[insert_slot] <= gap_start_q;
        attempt_q[insert_slot] <= '0;
        count_q[insert_slot] <= (ATTEMPT_W + 1)'(1);
      end
    end
  end

  // Issued lists and rejections until tk_out reports their last beat
  logic [CARRIERS-1:0][1:0] issued_count_q;
  logic [CARRIERS-1:0][1:0] issued_reject_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_count_q <= '0;
      issued_reject_q <= '0;
    end else if (flush) begin
      issued_count_q <= '0;
      issued_reject_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        logic push;
        logic pop;
        push = remove && sched_out_release_carrier == CARRIER_W'(c);
        pop = out_sched_list_done_valid && out_sched_list_done_carrier == CARRIER_W'(c);
        case ({push, pop})
          2'b10: begin
            issued_reject_q[c][issued_count_q[c][0]] <= sched_out_release_reject;
            issued_count_q[c] <= issued_count_q[c] + 2'd1;
          end
          2'b01: begin
            issued_reject_q[c] <= {1'b0, issued_reject_q[c][1]};
            issued_count_q[c] <= issued_count_q[c] - 2'd1;
          end
          2'b11: begin
            if (issued_count_q[c] == 2'd1) begin
              issued_reject_q[c][0] <= sched_out_release_reject;
            end else begin
              issued_reject_q[c] <= {sched_out_release_reject, issued_reject_q[c][1]};
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  for (genvar c = 0; c < CARRIERS; c++) begin : g_carrier
    logic pop_now;
    logic reject_issued;

    assign pop_now = out_sched_list_done_valid && out_sched_list_done_carrier == CARRIER_W'(c);
    assign reject_issued = pop_now
                           ? issued_count_q[c] == 2'd2 && issued_reject_q[c][1]
                           : (issued_count_q[c] != 2'd0 && issued_reject_q[c][0])
                             || (issued_count_q[c] == 2'd2 && issued_reject_q[c][1]);
    assign release_expand_busy[c] = valid_q[c] || valid_q[CARRIERS+c]
                                    || issued_count_q[c] != 2'd0;
    assign release_expand_reject_waiting[c] = valid_q[CARRIERS+c] || reject_issued;
  end

endmodule : tk_sched_release
