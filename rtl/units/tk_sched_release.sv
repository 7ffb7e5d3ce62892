// Scheduler window table and release commands

module tk_sched_release
  import tk_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             flush,
  input  logic [CYCLE_W-1:0]               now,
  input  logic                             list_release_probe_valid,
  input  logic [CYCLE_W-1:0]               list_release_probe_start,
  input  logic [CYCLE_W-1:0]               list_release_probe_end,
  input  logic                             list_release_take_valid,
  input  logic [CARRIER_W-1:0]             list_release_take_carrier,
  input  logic [CYCLE_W-1:0]               list_release_take_start,
  input  logic [CYCLE_W-1:0]               list_release_take_end,
  input  logic [CYCLE_W-1:0]               list_release_take_first_end,
  input  logic [ATTEMPT_W:0]               list_release_take_count,
  input  logic [CARRIERS-1:0]              list_release_cut,
  output logic                             release_list_window_hit,
  output logic [CARRIERS-1:0]              release_list_busy,
  input  logic [CARRIERS-1:0]              reject_release_due,
  output logic [CARRIERS-1:0]              release_reject_handover,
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
  output logic                             sched_out_release_list_reject,
  output logic [CYCLE_W-1:0]               sched_out_release_cycle,
  input  logic                             out_sched_list_done_valid,
  input  logic [CARRIER_W-1:0]             out_sched_list_done_carrier
);

  localparam int unsigned LenW = ATTEMPT_W + 4;
  localparam int unsigned Depth = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [CYCLE_W-1:0] RecordCycles = RECORD_BEATS;
  localparam logic [CYCLE_W-1:0] OutPrep = OUT_PREP;
  localparam logic [CYCLE_W-1:0] PrepLead = ADMIT_LEAD - RESULT_LATENCY;
  localparam int unsigned GapW = 3;

  // Prepared release command
  typedef struct packed {
    logic [CARRIER_W-1:0] carrier;
    logic [ATTEMPT_W-1:0] attempt;
    logic last;
    logic list_reject;
    logic [CYCLE_W-1:0] cycle;
    tk_attempt_t fields;
  } command_t;

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  // Window table, one list window per carrier, held until its end
  logic [CARRIERS-1:0] held_q;
  logic [CARRIERS-1:0] open_q;
  logic [CARRIERS-1:0] cut_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] start_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] end_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] first_end_q;
  logic [CARRIERS-1:0][ATTEMPT_W:0] count_q;
  logic [CARRIERS-1:0] take_here;

  for (genvar i = 0; i < CARRIERS; i++) begin : g_take
    assign take_here[i] = list_release_take_valid && list_release_take_carrier == CARRIER_W'(i);
  end

  // Compare the window of the next check with the table a cycle ahead of the check, against
  // both the whole window and its first record, and against the window taken in between. A
  // window cut in that cycle is free for the check, and the take is seen if it happened.
  logic [CARRIERS-1:0] probe_full;
  logic [CARRIERS-1:0] probe_first;
  logic probe_take;
  logic [CARRIERS-1:0] hit_full_q;
  logic [CARRIERS-1:0] hit_first_q;
  logic hit_take_q;
  logic [CARRIERS-1:0] cut_seen_q;
  logic take_seen_q;

  for (genvar i = 0; i < CARRIERS; i++) begin : g_probe
    assign probe_full[i] = held_q[i] && is_before(list_release_probe_start, end_q[i])
                           && is_before(start_q[i], list_release_probe_end);
    assign probe_first[i] = held_q[i] && is_before(list_release_probe_start, first_end_q[i])
                            && is_before(start_q[i], list_release_probe_end);
  end

  assign probe_take = is_before(list_release_probe_start, list_release_take_end)
                      && is_before(list_release_take_start, list_release_probe_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_full_q <= '0;
      hit_first_q <= '0;
      hit_take_q <= 1'b0;
    end else if (list_release_probe_valid) begin
      hit_full_q <= probe_full;
      hit_first_q <= probe_first;
      hit_take_q <= probe_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_seen_q <= '0;
      take_seen_q <= 1'b0;
    end else if (flush) begin
      cut_seen_q <= '0;
      take_seen_q <= 1'b0;
    end else begin
      cut_seen_q <= list_release_cut;
      take_seen_q <= list_release_take_valid;
    end
  end

  assign release_list_window_hit = ((hit_full_q & ~cut_seen_q) | (hit_first_q & cut_seen_q)) != '0
                                   || (hit_take_q && take_seen_q);

  // Compare the one-record window of a hand-over in the next cycle with the table. A window
  // taken or cut in this cycle lies at least ADMIT_LEAD ahead, and one that ends cannot
  // overlap, so the registered result is exact.
  logic [CYCLE_W-1:0] now_prep_q;
  logic [CYCLE_W-1:0] handover_low_q;
  logic [CYCLE_W-1:0] handover_high_q;
  logic [CARRIERS-1:0] handover_overlap;
  logic handover_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_prep_q <= OutPrep;
      handover_low_q <= OutPrep + 1'b1;
      handover_high_q <= OutPrep + 1'b1 + RecordCycles;
    end else begin
      now_prep_q <= now + OutPrep + 1'b1;
      handover_low_q <= now + OutPrep + 32'd2;
      handover_high_q <= now + OutPrep + 32'd2 + RecordCycles;
    end
  end

  for (genvar i = 0; i < CARRIERS; i++) begin : g_handover_overlap
    assign handover_overlap[i] = held_q[i] && is_before(handover_low_q, end_q[i])
                                 && is_before(start_q[i], handover_high_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handover_hit_q <= 1'b0;
    end else begin
      handover_hit_q <= handover_overlap != '0;
    end
  end

  // Mark each window that starts before the end of the next hand-over's window. While such a
  // window still has a record to release, a hand-over would overtake it after a stall, so it
  // waits. Without a stall the window overlaps the hand-over's window anyway.
  logic [CARRIERS-1:0] started_q;
  logic [CARRIERS-1:0] issue_open_q;
  logic handover_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
    end else begin
      for (int i = 0; i < CARRIERS; i++) begin
        started_q[i] <= is_before(start_q[i], handover_high_q) && !take_here[i];
      end
    end
  end

  assign handover_late = (issue_open_q & started_q) != '0;

  // Prepared commands, head first
  command_t fifo_q[Depth];
  logic [CountW-1:0] fifo_count_q;
  command_t head;
  logic head_valid;
  logic present;
  logic pop;

  assign head = fifo_q[0];
  assign head_valid = fifo_count_q != '0;
  assign present = head_valid && !is_before(now_prep_q, head.cycle);
  assign pop = present && out_sched_release_ready;

  // Hand over the lowest due rejection entry when its window is free, no earlier hand-over's
  // window is still ahead and no list record holds the port
  logic [GapW-1:0] gap_q;
  logic handover_open;
  logic handover_any;
  logic [CARRIER_W-1:0] handover_carrier;

  assign handover_open = !handover_hit_q && !handover_late && gap_q == '0 && !present
                         && out_sched_release_ready;

  always_comb begin
    logic found;
    found = 1'b0;
    release_reject_handover = '0;
    handover_carrier = '0;
    for (int c = 0; c < CARRIERS; c++) begin
      if (!found && reject_release_due[c]) begin
        found = 1'b1;
        release_reject_handover[c] = handover_open;
        handover_carrier = CARRIER_W'(c);
      end
    end
  end

  assign handover_any = release_reject_handover != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (flush) begin
      gap_q <= '0;
    end else if (handover_any) begin
      gap_q <= GapW'(RECORD_BEATS - 1);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  // Release port
  always_comb begin
    sched_out_release_valid = present || handover_any;
    sched_out_release_carrier = handover_carrier;
    sched_out_release_attempt = '0;
    sched_out_release_fields = '0;
    sched_out_release_last = 1'b1;
    sched_out_release_reject = !present;
    sched_out_release_list_reject = 1'b0;
    sched_out_release_cycle = now_prep_q;
    if (present) begin
      sched_out_release_carrier = head.carrier;
      sched_out_release_attempt = head.attempt;
      sched_out_release_fields = head.fields;
      sched_out_release_last = head.last;
      sched_out_release_list_reject = head.list_reject;
      sched_out_release_cycle = head.cycle;
    end
  end

  // Mark each window once it is within the preparation lead. Starts differ, so the marks rise
  // in start order, one per cycle at most, and their order is kept as an age matrix. A list is
  // decided at least ADMIT_LEAD before its start, so its count and kind are final by then.
  logic [CYCLE_W-1:0] near_edge_q;
  logic [CARRIERS-1:0] near_q;
  logic [CARRIERS-1:0] near_next;
  logic [CARRIERS-1:0][CARRIERS-1:0] older_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_edge_q <= PrepLead;
    end else begin
      near_edge_q <= now + PrepLead + 1'b1;
    end
  end

  for (genvar i = 0; i < CARRIERS; i++) begin : g_near
    assign near_next[i] = open_q[i] && !take_here[i] && !is_before(near_edge_q, start_q[i]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_q <= '0;
      older_q <= '0;
    end else if (flush) begin
      near_q <= '0;
      older_q <= '0;
    end else begin
      near_q <= near_next;
      for (int i = 0; i < CARRIERS; i++) begin
        if (near_next[i] && !near_q[i]) begin
          for (int j = 0; j < CARRIERS; j++) begin
            if (j != i) begin
              older_q[j][i] <= near_q[j];
              older_q[i][j] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Pick the oldest marked window with a command left to prepare
  logic [CARRIERS-1:0] prep_open_q;
  logic [CARRIERS-1:0][ATTEMPT_W-1:0] prep_attempt_q;
  logic [CARRIERS-1:0] candidate;
  logic [CARRIERS-1:0] first;
  logic pick_any;
  logic pick_cut;
  logic [CARRIER_W-1:0] pick_carrier;
  logic [ATTEMPT_W-1:0] pick_attempt;
  logic [CYCLE_W-1:0] pick_start;
  logic pick_last;
  logic room;
  logic prepare;

  assign candidate = near_q & prep_open_q;

  always_comb begin
    for (int i = 0; i < CARRIERS; i++) begin
      first[i] = candidate[i];
      for (int j = 0; j < CARRIERS; j++) begin
        if (j != i && candidate[j] && older_q[j][i]) begin
          first[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    pick_carrier = '0;
    pick_attempt = '0;
    pick_start = '0;
    pick_last = 1'b0;
    pick_cut = 1'b0;
    release_mem_addr = '0;
    for (int i = 0; i < CARRIERS; i++) begin
      if (first[i]) begin
        pick_carrier |= CARRIER_W'(i);
        pick_attempt |= prep_attempt_q[i];
        pick_start |= start_q[i];
        pick_last |= {1'b0, prep_attempt_q[i]} + 1'b1 == count_q[i];
        pick_cut |= cut_q[i];
        release_mem_addr |= STORE_ADDR_W'(i * ATTEMPT_MAX) + STORE_ADDR_W'(prep_attempt_q[i]);
      end
    end
  end

  logic p1_valid_q;
  command_t p1_q;
  logic [CYCLE_W-1:0] p1_start_q;
  logic [LenW-1:0] p1_offset_q;

  assign pick_any = first != '0;
  assign room = {1'b0, fifo_count_q} + (CountW + 1)'(p1_valid_q) < (CountW + 1)'(Depth);
  assign release_mem_req = pick_any && !pick_cut && room;
  assign prepare = pick_any && room && (pick_cut || mem_release_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else if (flush) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= prepare;
    end
  end

  // Place record j of a window at its start plus 5 j
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_q <= '0;
      p1_start_q <= '0;
      p1_offset_q <= '0;
    end else if (prepare) begin
      p1_start_q <= pick_start;
      p1_offset_q <= LenW'({pick_attempt, 2'b00}) + LenW'(pick_attempt);
      p1_q.carrier <= pick_carrier;
      p1_q.attempt <= pick_attempt;
      p1_q.last <= pick_last;
      p1_q.list_reject <= pick_cut;
    end
  end

  // Command queue
  logic [CountW-1:0] pop_count;
  command_t push_entry;

  assign pop_count = fifo_count_q - CountW'(pop);

  always_comb begin
    push_entry = p1_q;
    push_entry.cycle = p1_start_q + CYCLE_W'(p1_offset_q);
    push_entry.fields = p1_q.list_reject ? '0 : mem_release_attempt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q <= '0;
    end else if (flush) begin
      fifo_count_q <= '0;
    end else begin
      fifo_count_q <= pop_count + CountW'(p1_valid_q);
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : g_fifo
    command_t behind;

    if (i < Depth - 1) begin : g_shift
      assign behind = fifo_q[i+1];
    end else begin : g_end
      assign behind = fifo_q[i];
    end

    always_ff @(posedge clk) begin
      if (p1_valid_q && pop_count == CountW'(i)) begin
        fifo_q[i] <= push_entry;
      end else if (pop) begin
        fifo_q[i] <= behind;
      end
    end
  end

  // Table updates. A cut keeps the first record of the window and its record is the list's
  // rejection.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      open_q <= '0;
      prep_open_q <= '0;
      issue_open_q <= '0;
    end else if (flush) begin
      held_q <= '0;
      open_q <= '0;
      prep_open_q <= '0;
      issue_open_q <= '0;
    end else begin
      for (int i = 0; i < CARRIERS; i++) begin
        if (take_here[i]) begin
          held_q[i] <= 1'b1;
          open_q[i] <= 1'b1;
          prep_open_q[i] <= 1'b1;
          issue_open_q[i] <= 1'b1;
        end else begin
          if (pop && head.last && head.carrier == CARRIER_W'(i)) begin
            issue_open_q[i] <= 1'b0;
          end
          if (end_q[i] == now) begin
            held_q[i] <= 1'b0;
          end
          if (out_sched_list_done_valid && out_sched_list_done_carrier == CARRIER_W'(i)) begin
            open_q[i] <= 1'b0;
          end
          if (prepare && first[i] && pick_last) begin
            prep_open_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= '0;
      start_q <= '0;
      end_q <= '0;
      first_end_q <= '0;
      count_q <= '0;
      prep_attempt_q <= '0;
    end else begin
      for (int i = 0; i < CARRIERS; i++) begin
        if (take_here[i]) begin
          cut_q[i] <= 1'b0;
          start_q[i] <= list_release_take_start;
          end_q[i] <= list_release_take_end;
          first_end_q[i] <= list_release_take_first_end;
          count_q[i] <= list_release_take_count;
          prep_attempt_q[i] <= '0;
        end else begin
          if (list_release_cut[i]) begin
            cut_q[i] <= 1'b1;
            end_q[i] <= first_end_q[i];
            count_q[i] <= (ATTEMPT_W + 1)'(1);
          end
          if (prepare && first[i]) begin
            prep_attempt_q[i] <= prep_attempt_q[i] + 1'b1;
          end
        end
      end
    end
  end

  // Lists in flight, from their check until tk_out reports their last beat
  assign release_list_busy = open_q;

endmodule : tk_sched_release
