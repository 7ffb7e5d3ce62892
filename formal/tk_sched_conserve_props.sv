// Conservation proofs of the scheduler's list control and release

module tk_sched_conserve_props
  import tk_pkg::*;
(
  input logic                            clk,
  input logic                            rst_n,
  input logic                            flush,
  input logic                            tb_strobe,
  input logic [31:0]                     tb_count,
  input tk_carrier_cfg_t [CARRIERS-1:0]  regs_all_cfg,
  input logic                            llrbuf_sched_trigger_valid,
  input logic [CARRIER_W-1:0]            llrbuf_sched_trigger_carrier,
  input logic                            llrbuf_sched_trigger_bank,
  input logic                            expand_list_walk_done,
  input logic                            expand_list_drained,
  input logic                            expand_list_too_many,
  input logic [ATTEMPT_W:0]              expand_list_attempt_count,
  input logic [ATTEMPT_W:0]              expand_list_valid_count,
  input logic [ATTEMPT_MAX-1:0]          expand_list_valid_map,
  input logic                            expand_list_pinned,
  input tk_mode_e                        expand_list_mode,
  input tk_carrier_cfg_t                 expand_list_cfg,
  input logic                            plan_list_done,
  input logic                            plan_list_miss,
  input logic [ATTEMPT_MAX-1:0]          plan_list_core_map,
  input logic                            mem_release_grant,
  input tk_attempt_t                     mem_release_attempt,
  input logic                            out_sched_release_ready,
  input logic                            out_sched_list_done_valid,
  input logic [CARRIER_W-1:0]            out_sched_list_done_carrier,
  input logic                            dispatch_top_done_valid,
  input logic [CARRIER_W-1:0]            dispatch_top_done_carrier,
  input logic                            dispatch_top_done_bank
);

  localparam int SLOTS = 2 * CARRIERS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam logic [CYCLE_W-1:0] RANGE = CYCLE_W'(1) << 24;

  // Count cycles and latch the slot start as the scheduler top does
  logic [CYCLE_W-1:0] now;
  logic slot_seen;
  logic [31:0] slot_count;
  logic [CYCLE_W-1:0] slot_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
      slot_seen <= 1'b0;
      slot_count <= '0;
      slot_cycle <= '0;
    end else begin
      now <= now + 1'b1;
      if (tb_strobe && tb_count[3:0] == 4'd0) begin
        slot_seen <= 1'b1;
        slot_count <= tb_count;
        slot_cycle <= now;
      end
    end
  end

  // Outputs of the two units
  logic [CARRIERS-1:0] sched_regs_expanding;
  logic [CARRIERS-1:0] sched_regs_in_flight;
  logic [CARRIERS-1:0] sched_regs_reject;
  logic sched_out_ctx_valid;
  logic [CARRIER_W-1:0] sched_out_ctx_carrier;
  tk_list_ctx_t sched_out_ctx;
  logic sched_out_reject_valid;
  logic [CARRIER_W-1:0] sched_out_reject_carrier;
  tk_reason_e sched_out_reject_reason;
  logic [31:0] sched_out_reject_timestamp;
  logic [1:0] sched_out_reject_list_log;
  logic list_expand_idle;
  logic list_expand_load;
  logic list_expand_walk;
  logic list_expand_unpin;
  logic [CARRIER_W-1:0] list_expand_carrier;
  logic [2:0] list_expand_window_count;
  logic [CARRIERS-1:0] release_list_busy;
  logic [CARRIERS-1:0] release_list_reject_waiting;
  logic release_list_overlap;
  logic release_list_gap_done;
  logic list_release_query_valid;
  logic [CYCLE_W-1:0] list_release_query_deadline;
  logic [ATTEMPT_W:0] list_release_query_count;
  logic list_release_gap_valid;
  logic [CYCLE_W-1:0] list_release_gap_deadline;
  logic list_release_gap_seen;
  logic list_release_insert_list;
  logic list_release_insert_reject;
  logic [CARRIER_W-1:0] list_release_carrier;
  logic list_plan_start;
  logic [ATTEMPT_W:0] list_plan_count;
  logic [ATTEMPT_MAX-1:0] list_plan_valid_map;
  logic [CYCLE_W-1:0] list_plan_deadline;
  logic [CARRIER_W-1:0] list_plan_carrier;
  logic list_plan_commit;
  logic list_dispatch_admit;
  logic [CARRIER_W-1:0] list_dispatch_carrier;
  logic [ATTEMPT_MAX-1:0] list_dispatch_valid_map;
  logic [ATTEMPT_W:0] list_dispatch_count;
  logic [ATTEMPT_MAX-1:0] list_dispatch_core_map;
  tk_list_ctx_t list_dispatch_ctx;
  logic list_dispatch_bank;
  logic [1:0] list_dispatch_window_base;
  logic list_top_done_req;
  logic [CARRIER_W-1:0] list_top_done_carrier;
  logic list_top_done_bank;
  logic top_list_done_ack;
  logic release_mem_req;
  logic [STORE_ADDR_W-1:0] release_mem_addr;
  logic sched_out_release_valid;
  logic [CARRIER_W-1:0] sched_out_release_carrier;
  logic [ATTEMPT_W-1:0] sched_out_release_attempt;
  tk_attempt_t sched_out_release_fields;
  logic sched_out_release_last;
  logic sched_out_release_reject;
  logic [CYCLE_W-1:0] sched_out_release_cycle;

  tk_sched_list u_list (.*);

  tk_sched_release u_release (.*);

  // Merge list-done as the scheduler top does
  logic done_valid_q;
  logic [CARRIER_W-1:0] done_carrier_q;
  logic done_bank_q;

  assign top_list_done_ack = list_top_done_req && !dispatch_top_done_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_carrier_q <= '0;
      done_bank_q <= 1'b0;
    end else if (flush) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= dispatch_top_done_valid || list_top_done_req;
      if (dispatch_top_done_valid) begin
        done_carrier_q <= dispatch_top_done_carrier;
        done_bank_q <= dispatch_top_done_bank;
      end else if (list_top_done_req) begin
        done_carrier_q <= list_top_done_carrier;
        done_bank_q <= list_top_done_bank;
      end
    end
  end

`ifdef FORMAL

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  // Start from reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Keep every deadline within a small range of the counter
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) assume (regs_all_cfg[c].deadline_offset < RANGE);
    assume (expand_list_attempt_count <= (ATTEMPT_W + 1)'(ATTEMPT_MAX));
    assume (expand_list_valid_count <= expand_list_attempt_count);
  end

  // Track open triggers, and the admitted lists whose done comes from dispatch
  logic [CARRIERS-1:0][1:0] trigger_open_q;
  logic [CARRIERS-1:0][1:0] dispatch_open_q;
  logic dispatch_done_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_open_q <= '0;
      dispatch_open_q <= '0;
      dispatch_done_last_q <= 1'b0;
    end else if (flush) begin
      trigger_open_q <= '0;
      dispatch_open_q <= '0;
      dispatch_done_last_q <= 1'b0;
    end else begin
      dispatch_done_last_q <= dispatch_top_done_valid;
      if (done_valid_q) trigger_open_q[done_carrier_q][done_bank_q] <= 1'b0;
      if (llrbuf_sched_trigger_valid) begin
        trigger_open_q[llrbuf_sched_trigger_carrier][llrbuf_sched_trigger_bank] <= 1'b1;
      end
      if (dispatch_top_done_valid) dispatch_open_q[dispatch_top_done_carrier][dispatch_top_done_bank] <= 1'b0;
      if (list_dispatch_admit) dispatch_open_q[list_dispatch_carrier][list_dispatch_bank] <= 1'b1;
    end
  end

  // Trigger only a bank in SEARCH that its list has freed. Dispatch reports an admitted list
  // once, and two rate recoveries never end on consecutive cycles.
  always_comb begin
    if (rst_n && !flush) begin
      if (llrbuf_sched_trigger_valid) begin
        assume (!trigger_open_q[llrbuf_sched_trigger_carrier][llrbuf_sched_trigger_bank]);
      end
      if (dispatch_top_done_valid) begin
        assume (dispatch_open_q[dispatch_top_done_carrier][dispatch_top_done_bank]);
        assume (!dispatch_done_last_q);
      end
    end
  end

  // Let the planner answer no sooner than its fastest plan, once per start, and meet the
  // deadline with at least the release lead to spare when it admits
  logic plan_busy_q;
  logic [1:0] plan_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_busy_q <= 1'b0;
      plan_age_q <= '0;
    end else if (flush) begin
      plan_busy_q <= 1'b0;
    end else if (list_plan_start) begin
      plan_busy_q <= 1'b1;
      plan_age_q <= '0;
    end else begin
      if (plan_list_done) plan_busy_q <= 1'b0;
      if (plan_age_q != 2'd3) plan_age_q <= plan_age_q + 2'd1;
    end
  end

  always_comb begin
    if (rst_n && !flush && plan_list_done) begin
      assume (plan_busy_q && plan_age_q == 2'd3 && !list_plan_start);
      if (!plan_list_miss) assume (!is_before(list_plan_deadline, now + CYCLE_W'(RELEASE_LEAD)));
    end
  end

  // Track every window's commands as the list controller admits it
  logic [CYCLE_W-1:0] query_deadline_q;
  logic [ATTEMPT_W:0] query_count_q;
  logic [SLOTS-1:0] window_open_q;
  logic [SLOTS-1:0][ATTEMPT_W:0] next_q;
  logic [SLOTS-1:0][ATTEMPT_W:0] count_q;
  logic [SLOTS-1:0][CYCLE_W-1:0] start_q;
  logic [CARRIERS-1:0] released_q;
  logic fire;
  logic insert;
  logic [SLOT_W-1:0] fire_slot;
  logic [SLOT_W-1:0] insert_slot;
  logic fire_seen_q;
  logic [CYCLE_W-1:0] fire_cycle_q;

  assign fire = sched_out_release_valid && out_sched_release_ready;
  assign fire_slot = {sched_out_release_reject, sched_out_release_carrier};
  assign insert = list_release_insert_list || list_release_insert_reject;
  assign insert_slot = {list_release_insert_reject, list_release_carrier};

  always_ff @(posedge clk) begin
    if (list_release_query_valid) begin
      query_deadline_q <= list_release_query_deadline;
      query_count_q <= list_release_query_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q <= '0;
      released_q <= '0;
      fire_seen_q <= 1'b0;
      fire_cycle_q <= '0;
      next_q <= '0;
      count_q <= '0;
      start_q <= '0;
    end else if (flush) begin
      window_open_q <= '0;
      released_q <= '0;
      fire_seen_q <= 1'b0;
    end else begin
      if (fire) begin
        fire_seen_q <= 1'b1;
        fire_cycle_q <= sched_out_release_cycle;
        next_q[fire_slot] <= next_q[fire_slot] + 1'b1;
        if (sched_out_release_last) begin
          window_open_q[fire_slot] <= 1'b0;
          if (!sched_out_release_reject) released_q[sched_out_release_carrier] <= 1'b1;
        end
      end
      if (out_sched_list_done_valid) released_q[out_sched_list_done_carrier] <= 1'b0;
      if (insert) begin
        window_open_q[insert_slot] <= 1'b1;
        next_q[insert_slot] <= '0;
        count_q[insert_slot] <= list_release_insert_list ? query_count_q : (ATTEMPT_W + 1)'(1);
        start_q[insert_slot] <= query_deadline_q;
      end
    end
  end

  // The output unit ends a list only after its last record was released
  always_comb begin
    if (rst_n && !flush && out_sched_list_done_valid) assume (released_q[out_sched_list_done_carrier]);
  end

  // Check that every trigger ends in one list-done and that none is lost on the way
  always_comb begin
    if (rst_n && !init_q && !flush) begin
      if (done_valid_q) assert (trigger_open_q[done_carrier_q][done_bank_q]);
      assert (!(u_list.done_now && list_top_done_req && !top_list_done_ack));
      assert (4'(u_list.trig_wr_q - u_list.trig_rd_q) <= 4'(SLOTS));
    end
  end

  // Check that a window is inserted only where no command of an earlier one is left
  always_comb begin
    if (rst_n && !init_q && !flush) begin
      if (insert) assert (!window_open_q[insert_slot]);
      assert (!(list_release_insert_list && list_release_insert_reject));
    end
  end

  // Check one command per attempt, in attempt and time order, none early
  always_comb begin
    if (rst_n && !init_q && !flush && fire) begin
      assert (window_open_q[fire_slot]);
      assert (sched_out_release_attempt == next_q[fire_slot][ATTEMPT_W-1:0]);
      assert (sched_out_release_last == (next_q[fire_slot] + 1'b1 == count_q[fire_slot]));
      if (!sched_out_release_reject) begin
        assert (sched_out_release_cycle
                == start_q[fire_slot] + CYCLE_W'({sched_out_release_attempt, 2'b00})
                   + CYCLE_W'(sched_out_release_attempt));
      end
      assert (!is_before(now + CYCLE_W'(OUT_PREP), sched_out_release_cycle));
      if (fire_seen_q) assert (is_before(fire_cycle_q, sched_out_release_cycle));
    end
  end

  // Check that no two windows held in the table overlap
  always_comb begin
    if (rst_n && !init_q && !flush) begin
      for (int i = 0; i < SLOTS; i++) begin
        for (int j = i + 1; j < SLOTS; j++) begin
          if (u_release.held_q[i] && u_release.held_q[j]) begin
            assert (!(is_before(u_release.start_q[i], u_release.end_q[j])
                      && is_before(u_release.start_q[j], u_release.end_q[i])));
          end
        end
      end
    end
  end

`endif

endmodule : tk_sched_conserve_props
