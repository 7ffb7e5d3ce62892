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
  input logic [CARRIERS-1:0][7:0]        regs_sched_attempt_count,
  input logic                            llrbuf_sched_trigger_valid,
  input logic [CARRIER_W-1:0]            llrbuf_sched_trigger_carrier,
  input logic                            llrbuf_sched_trigger_bank,
  input logic [1:0]                      llrbuf_sched_trigger_window_base,
  input logic [2:0]                      llrbuf_sched_trigger_window_count,
  input logic                            llrbuf_sched_region_valid,
  input logic [CARRIER_W-1:0]            llrbuf_sched_region_carrier,
  input logic                            expand_list_walk_done,
  input logic                            expand_list_drained,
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
  input logic                            out_sched_list_reject_ready,
  input logic                            out_sched_list_done_valid,
  input logic [CARRIER_W-1:0]            out_sched_list_done_carrier,
  input logic                            dispatch_top_done_valid,
  input logic [CARRIER_W-1:0]            dispatch_top_done_carrier,
  input logic                            dispatch_top_done_bank
);

  localparam int SLOTS = 2 * CARRIERS;
  localparam logic [CYCLE_W-1:0] RANGE = CYCLE_W'(1) << 24;

  // Outputs of the units
  logic [CYCLE_W-1:0] now;
  logic sched_regs_slot_start;
  logic [31:0] sched_regs_slot_count;
  logic [CYCLE_W-1:0] sched_regs_slot_cycle;
  logic sched_regs_slot_seen;
  logic [CARRIERS-1:0] region_seen;
  logic [CARRIERS-1:0][CYCLE_W-1:0] region_cycle;
  logic [CARRIERS-1:0][31:0] region_count;
  logic sched_llrbuf_done_valid;
  logic [CARRIER_W-1:0] sched_llrbuf_done_carrier;
  logic sched_llrbuf_done_bank;
  logic [CARRIERS-1:0] sched_regs_expanding;
  logic [CARRIERS-1:0] sched_regs_in_flight;
  logic [CARRIERS-1:0] sched_regs_reject;
  logic list_expand_abort;
  logic list_plan_abort;
  logic list_check_reject_valid;
  logic [CARRIER_W-1:0] list_check_reject_carrier;
  tk_reason_e list_check_reject_reason;
  logic [CYCLE_W-1:0] list_check_reject_base;
  logic [31:0] list_check_reject_timestamp;
  logic [1:0] list_check_reject_list_log;
  logic [CARRIERS-1:0] list_reject_valid;
  tk_reason_e [CARRIERS-1:0] list_reject_reason;
  logic [CARRIERS-1:0][31:0] list_reject_timestamp;
  logic [CARRIERS-1:0][1:0] list_reject_list_log;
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
  logic list_expand_bank;
  logic [1:0] list_expand_window_base;
  logic [2:0] list_expand_window_count;
  logic [CARRIERS-1:0] release_list_busy;
  logic release_list_window_hit;
  logic list_release_probe_valid;
  logic [CYCLE_W-1:0] list_release_probe_start;
  logic [CYCLE_W-1:0] list_release_probe_end;
  logic list_release_take_valid;
  logic [CARRIER_W-1:0] list_release_take_carrier;
  logic [CYCLE_W-1:0] list_release_take_start;
  logic [CYCLE_W-1:0] list_release_take_end;
  logic [CYCLE_W-1:0] list_release_take_first_end;
  logic [ATTEMPT_W:0] list_release_take_count;
  logic [CARRIERS-1:0] list_release_cut;
  logic [CARRIERS-1:0] reject_release_due;
  logic [CARRIERS-1:0] release_reject_handover;
  logic sched_out_list_reject_valid;
  logic [CARRIER_W-1:0] sched_out_list_reject_carrier;
  tk_reason_e sched_out_list_reject_reason;
  logic [31:0] sched_out_list_reject_timestamp;
  logic [1:0] sched_out_list_reject_list_log;
  logic sched_out_release_list_reject;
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
  logic [CARRIERS*BANKS-1:0] list_top_done_mask;
  logic release_mem_req;
  logic [STORE_ADDR_W-1:0] release_mem_addr;
  logic sched_out_release_valid;
  logic [CARRIER_W-1:0] sched_out_release_carrier;
  logic [ATTEMPT_W-1:0] sched_out_release_attempt;
  tk_attempt_t sched_out_release_fields;
  logic sched_out_release_last;
  logic sched_out_release_reject;
  logic [CYCLE_W-1:0] sched_out_release_cycle;

  tk_sched_base u_base (.*);

  tk_sched_list u_list (.*);


  tk_sched_reject u_reject (.*);

  tk_sched_release u_release (.*);

  // Start from reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  // Check the release rules
  tk_sched_release_rules u_rules (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .init(init_q),
    .now(now),
    .take_valid(list_release_take_valid),
    .take_carrier(list_release_take_carrier),
    .take_start(list_release_take_start),
    .take_end(list_release_take_end),
    .take_count(list_release_take_count),
    .cut(list_release_cut),
    .admit_valid(list_plan_commit),
    .admit_carrier(list_plan_carrier),
    .handover(release_reject_handover),
    .sched_out_release_valid(sched_out_release_valid),
    .out_sched_release_ready(out_sched_release_ready),
    .sched_out_release_carrier(sched_out_release_carrier),
    .sched_out_release_attempt(sched_out_release_attempt),
    .sched_out_release_last(sched_out_release_last),
    .sched_out_release_reject(sched_out_release_reject),
    .sched_out_release_list_reject(sched_out_release_list_reject),
    .sched_out_release_cycle(sched_out_release_cycle),
    .out_sched_list_done_valid(out_sched_list_done_valid),
    .out_sched_list_done_carrier(out_sched_list_done_carrier),
    .window_held(u_release.held_q),
    .window_start(u_release.start_q),
    .window_end(u_release.end_q)
  );

`ifdef FORMAL

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_open_q <= '0;
      dispatch_open_q <= '0;
    end else if (flush) begin
      trigger_open_q <= '0;
      dispatch_open_q <= '0;
    end else begin
      if (sched_llrbuf_done_valid) begin
        trigger_open_q[sched_llrbuf_done_carrier][sched_llrbuf_done_bank] <= 1'b0;
      end
      if (llrbuf_sched_trigger_valid) begin
        trigger_open_q[llrbuf_sched_trigger_carrier][llrbuf_sched_trigger_bank] <= 1'b1;
      end
      if (dispatch_top_done_valid) dispatch_open_q[dispatch_top_done_carrier][dispatch_top_done_bank] <= 1'b0;
      if (list_dispatch_admit) dispatch_open_q[list_dispatch_carrier][list_dispatch_bank] <= 1'b1;
    end
  end

  // Trigger only a bank in SEARCH that its list has freed, and let dispatch report an admitted
  // list once, in any cycle
  always_comb begin
    if (rst_n && !flush) begin
      if (llrbuf_sched_trigger_valid) begin
        assume (!trigger_open_q[llrbuf_sched_trigger_carrier][llrbuf_sched_trigger_bank]);
      end
      if (dispatch_top_done_valid) begin
        assume (dispatch_open_q[dispatch_top_done_carrier][dispatch_top_done_bank]);
      end
    end
  end

  // Let the planner answer no sooner than its fastest plan, once per start
  logic plan_busy_q;
  logic [1:0] plan_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_busy_q <= 1'b0;
      plan_age_q <= '0;
    end else if (flush || list_plan_abort) begin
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
    end
  end


  // Check that every trigger ends in one list-done and that none is lost on the way
  always_comb begin
    if (rst_n && !init_q && !flush) begin
      if (sched_llrbuf_done_valid) begin
        assert (trigger_open_q[sched_llrbuf_done_carrier][sched_llrbuf_done_bank]);
      end
      assert ((list_top_done_mask & u_base.pending_q) == '0);
      if (list_plan_commit) begin
        assert (!is_before(list_plan_deadline, now + CYCLE_W'(ADMIT_LEAD)));
      end
    end
  end

`endif

`ifdef TK_INDUCT

  // Helper invariants of the induction. Each holds in every state reachable from reset, so the
  // step may assume it in the states before the one it checks.
  localparam logic [CYCLE_W-1:0] LEAD = ADMIT_LEAD;
  localparam int STAGES = TRIGGER_CHECK - 2;
  localparam logic [CYCLE_W-1:0] REJECT_MIN = REJECT_LATENCY;
  localparam logic [CYCLE_W-1:0] RECORD = RECORD_BEATS;

  // Bound the age of a region's slot at its trigger, which is at most a slot in the product
  always_comb begin
    if (rst_n && llrbuf_sched_trigger_valid && region_seen[llrbuf_sched_trigger_carrier]) begin
      assume (now - region_cycle[llrbuf_sched_trigger_carrier] < RANGE);
    end
  end

  // Let the output unit take every record less than 2^28 cycles after its release cycle, so
  // that the cycles of the records still to be released stay comparable with the counter
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (u_rules.open_q[c]) assume (now - u_release.start_q[c] < CYCLE_W'(1) << 28
                                       || u_release.start_q[c] - now < CYCLE_W'(1) << 28);
      end
    end
  end

  // Count where each open trigger is held: on its way to the check, as a checked list, with
  // dispatch, waiting for the merge, or as the merged list-done
  logic [CARRIERS-1:0][1:0][3:0] held_count;

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      for (int b = 0; b < 2; b++) begin
        held_count[c][b] = 4'(u_list.slot_valid_q[c] && u_list.slot_q[c].bank == 1'(b))
                           + 4'(dispatch_open_q[c][b])
                           + 4'(u_base.pending_q[2 * c + b])
                           + 4'(u_base.sched_llrbuf_done_valid
                                && u_base.sched_llrbuf_done_carrier == CARRIER_W'(c)
                                && u_base.sched_llrbuf_done_bank == 1'(b));
        for (int i = 0; i < STAGES; i++) begin
          held_count[c][b] += 4'(u_list.stage_valid_q[i] && u_list.stage_q[i].carrier == CARRIER_W'(c)
                                 && u_list.stage_q[i].bank == 1'(b));
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        for (int b = 0; b < 2; b++) begin
          assert (held_count[c][b] == 4'(trigger_open_q[c][b]));
        end
      end
    end
  end

  // Check the fields formed on the way to the check against the trigger's own inputs
  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < STAGES; i++) begin
        if (u_list.stage_valid_q[i]) begin
          assert (u_list.stage_q[i].check == now + CYCLE_W'(STAGES - 1 - i));
          assert (u_list.stage_q[i].offset < RANGE);
          if (u_list.stage_q[i].seen) begin
            assert (now - u_list.stage_q[i].cycle < RANGE + CYCLE_W'(i + 1));
          end
          if (i == 1) begin
            assert ({u_list.stage_q[i].deadline_carry, u_list.stage_q[i].deadline[CYCLE_W/2-1:0]}
                    == {1'b0, u_list.stage_q[i].cycle[CYCLE_W/2-1:0]}
                       + {1'b0, u_list.stage_q[i].offset[CYCLE_W/2-1:0]});
          end
          if (i >= 2) begin
            assert (u_list.stage_q[i].deadline == u_list.stage_q[i].cycle + u_list.stage_q[i].offset);
          end
          if (i >= 3) assert (u_list.stage_q[i].lead == u_list.stage_q[i].deadline - LEAD);
          if (i == 1 || i == 2) begin
            assert (u_list.stage_q[i].reject_min == u_list.stage_q[i].check + REJECT_MIN);
          end
          if (i >= 3) begin
            assert (u_list.stage_q[i].reject_min
                    == (u_list.stage_q[i].seen
                        && is_before(u_list.stage_q[i].check + REJECT_MIN, u_list.stage_q[i].deadline)
                        ? u_list.stage_q[i].deadline : u_list.stage_q[i].check + REJECT_MIN));
            assert (u_list.stage_q[i].window_end
                    == u_list.stage_q[i].deadline + CYCLE_W'({u_list.stage_q[i].count, 2'b00})
                       + CYCLE_W'(u_list.stage_q[i].count));
          end
          if (i >= 2) begin
            assert (u_list.stage_q[i].length
                    == 11'({u_list.stage_q[i].count, 2'b00}) + 11'(u_list.stage_q[i].count));
          end
          if (i >= 4) assert (u_list.stage_q[i].first_end == u_list.stage_q[i].deadline + RECORD);
          if (i == 5) begin
            assert (u_list.stage_q[i].empty == (u_list.stage_q[i].count == '0));
            assert (u_list.stage_q[i].too_many == (u_list.stage_q[i].count > 8'(ATTEMPT_MAX)));
          end
          if (i >= 4) assert (u_list.stage_q[i].lead_last == u_list.stage_q[i].lead - 1'b1);
          if (i == 5) begin
            assert (u_list.stage_q[i].late == !is_before(u_list.stage_q[i].check, u_list.stage_q[i].lead));
            assert (u_list.stage_q[i].lead_next
                    == !is_before(u_list.stage_q[i].check, u_list.stage_q[i].lead_last));
          end
        end
      end
    end
  end

  // Keep each checked list's deadline between the admission lead and the offset range ahead,
  // with its lead flag set exactly in the last cycle of that lead
  logic [CARRIERS-1:0][CYCLE_W-1:0] slot_ahead;

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) slot_ahead[c] = u_list.slot_q[c].deadline - now;
  end

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (u_list.slot_valid_q[c]) begin
          assert (slot_ahead[c] >= LEAD && slot_ahead[c] < RANGE);
          assert (u_list.slot_q[c].lead_last == u_list.slot_q[c].deadline - LEAD - 1'b1);
          assert (u_list.slot_lead_q[c] == (slot_ahead[c] == LEAD));
        end
      end
      for (int c = 0; c < CARRIERS; c++) begin
        if (u_rules.open_q[c] && !u_rules.admitted_q[c] && !u_rules.cut_q[c]) begin
          assert (u_list.slot_valid_q[c]);
        end
        if (u_list.slot_valid_q[c]) begin
          assert (u_release.open_q[c] && u_rules.open_q[c]);
          assert (!u_rules.admitted_q[c] && !u_rules.cut_q[c] && u_rules.next_q[c] == '0);
          assert (u_rules.start_q[c] == u_list.slot_q[c].deadline);
        end
      end
      // LIST_LOAD to LIST_RESULT
      if (u_list.state_q >= 3'd1 && u_list.state_q <= 3'd5) begin
        assert (u_list.slot_valid_q[u_list.cur_q]);
      end
    end
  end

  // Keep a waiting rejection entry's earliest release well past the carrier's last hand-over
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (u_reject.waiting_q[c] && u_rules.handover_held_q[c]) begin
          assert (u_reject.earliest_q[c] - u_rules.handover_start_q[c] - CYCLE_W'(48) < 2 * RANGE);
        end
      end
    end
  end

`include "tk_sched_release_inv.svh"

`endif

endmodule : tk_sched_conserve_props
