// Scheduler checker

module tk_sched_check
  import tk_pkg::*;
(
  input logic                                   clk,
  input logic                                   rst_n,
  input logic                                   flush,
  input logic [CYCLE_W-1:0]                     now,
  input logic                                   llrbuf_sched_trigger_valid,
  input logic [CARRIER_W-1:0]                   llrbuf_sched_trigger_carrier,
  input logic                                   llrbuf_sched_trigger_bank,
  input logic [CARRIERS-1:0]                    sched_regs_expanding,
  input logic [CARRIERS-1:0]                    expanding_list,
  input logic                                   sched_llrbuf_done_valid,
  input logic [CARRIER_W-1:0]                   sched_llrbuf_done_carrier,
  input logic                                   sched_llrbuf_done_bank,
  input logic                                   sched_fset_pred_valid,
  input logic                                   fset_sched_pred_ready,
  input tk_set_key_t                            sched_fset_pred_key,
  input logic                                   sched_fset_load_valid,
  input logic                                   fset_sched_load_ready,
  input logic                                   sched_fset_load_core,
  input tk_set_key_t                            sched_fset_load_key,
  input logic                                   sched_rrec_valid,
  input logic                                   rrec_sched_ready,
  input tk_rrec_job_t                           sched_rrec_job,
  input logic [1:0]                             sched_core_start_valid,
  input logic [1:0]                             core_sched_start_ready,
  input tk_core_job_t [1:0]                     sched_core_job,
  input logic [1:0]                             core_sched_busy,
  input logic                                   sched_out_release_valid,
  input logic                                   out_sched_release_ready,
  input logic [CARRIER_W-1:0]                   sched_out_release_carrier,
  input logic [ATTEMPT_W-1:0]                   sched_out_release_attempt,
  input logic                                   sched_out_release_last,
  input logic                                   sched_out_release_reject,
  input logic [CYCLE_W-1:0]                     sched_out_release_cycle,
  input logic                                   plan_check_valid,
  input logic [CARRIER_W-1:0]                   plan_check_carrier,
  input logic [ATTEMPT_W-1:0]                   plan_check_attempt,
  input logic [CYCLE_W-1:0]                     plan_check_start,
  input logic                                   plan_check_core,
  input logic                                   list_plan_commit,
  input logic [CARRIER_W-1:0]                   list_plan_carrier,
  input logic [ATTEMPT_MAX-1:0]                 list_plan_valid_map,
  input logic [ATTEMPT_W:0]                     expand_list_attempt_count,
  input logic                                   sched_out_ctx_valid,
  input logic [CYCLE_W-1:0]                     plan_now,
  input logic [2:0]                             release_queue_count,
  input logic                                   check_valid,
  input logic [CARRIER_W-1:0]                   check_carrier,
  input logic                                   check_pass,
  input tk_reason_e                             check_reason,
  input logic                                   check_seen,
  input logic [CYCLE_W-1:0]                     check_deadline,
  input logic [CARRIERS-1:0]                    list_slot_valid,
  input logic                                   window_hit,
  input logic                                   take_valid,
  input logic [CARRIER_W-1:0]                   take_carrier,
  input logic [CYCLE_W-1:0]                     take_start,
  input logic [CYCLE_W-1:0]                     take_end,
  input logic [ATTEMPT_W:0]                     take_count,
  input logic [CARRIERS-1:0]                    cut,
  input logic [CARRIERS-1:0]                    list_busy,
  input logic [CARRIERS-1:0]                    window_held,
  input logic [CARRIERS-1:0][CYCLE_W-1:0]       window_start,
  input logic [CARRIERS-1:0][CYCLE_W-1:0]       window_end,
  input logic [CARRIERS-1:0]                    window_near,
  input logic [CARRIERS-1:0]                    handover,
  input logic                                   list_present,
  input logic                                   sched_out_release_list_reject,
  input logic [CARRIERS-1:0]                    list_note_pending
);

  localparam logic [CYCLE_W-1:0] RecordCycles = RECORD_BEATS;
  localparam logic [CYCLE_W-1:0] RejectLatency = REJECT_LATENCY;
  localparam logic [CYCLE_W-1:0] OutPrep = OUT_PREP;
  localparam logic [CYCLE_W-1:0] DispatchLead = DISPATCH_LEAD;

  logic reset_active;

  assign reset_active = !rst_n || flush;

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  // Handshakes hold until taken
  a_pred_hold :
  assert property (@(posedge clk) disable iff (reset_active)
    sched_fset_pred_valid && !fset_sched_pred_ready
    |=> sched_fset_pred_valid && $stable(sched_fset_pred_key));

  a_load_hold :
  assert property (@(posedge clk) disable iff (reset_active)
    sched_fset_load_valid && !fset_sched_load_ready
    |=> sched_fset_load_valid && $stable(sched_fset_load_key) && $stable(sched_fset_load_core));

  a_rrec_hold :
  assert property (@(posedge clk) disable iff (reset_active)
    sched_rrec_valid && !rrec_sched_ready |=> sched_rrec_valid && $stable(sched_rrec_job));

  a_release_hold :
  assert property (@(posedge clk) disable iff (reset_active)
    sched_out_release_valid && !out_sched_release_ready
    |=> sched_out_release_valid && $stable(sched_out_release_cycle)
        && $stable(sched_out_release_carrier) && $stable(sched_out_release_attempt)
        && $stable(sched_out_release_last) && $stable(sched_out_release_reject));

  for (genvar k = 0; k < 2; k++) begin : g_core_hold
    a_start_hold :
    assert property (@(posedge clk) disable iff (reset_active)
      sched_core_start_valid[k] && !core_sched_start_ready[k]
      |=> sched_core_start_valid[k] && $stable(sched_core_job[k]));
  end

  // Plans count from the commit cycle plus the dispatch lead
  a_plan_now :
  assert property (@(posedge clk) disable iff (reset_active)
    sched_out_ctx_valid |-> plan_now == now + DispatchLead);

  // The walk makes the attempts that the count at the check promised
  a_plan_attempts :
  assert property (@(posedge clk) disable iff (reset_active)
    list_plan_commit |-> expand_list_attempt_count != '0
                         && expand_list_attempt_count <= (ATTEMPT_W + 1)'(ATTEMPT_MAX));

  // The walk makes exactly the attempts of the window taken at the check
  logic [CARRIERS-1:0][ATTEMPT_W:0] take_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_count_q <= '0;
    end else if (take_valid) begin
      take_count_q[take_carrier] <= take_count;
    end
  end

  a_plan_window :
  assert property (@(posedge clk) disable iff (reset_active)
    list_plan_commit |-> expand_list_attempt_count == take_count_q[list_plan_carrier]);

  // A list that passed its check is the only one of its carrier
  a_check_one_list :
  assert property (@(posedge clk) disable iff (reset_active)
    check_pass |-> !list_slot_valid[check_carrier]);

  // Rejection windows, one per carrier at most, from their hand-over to their end
  logic [CARRIERS-1:0] reject_held_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] reject_start_q;
  logic release_fire;
  logic handover_fire;
  logic [CYCLE_W-1:0] handover_start;

  assign release_fire = sched_out_release_valid && out_sched_release_ready;
  assign handover_fire = release_fire && sched_out_release_reject;
  assign handover_start = now + OutPrep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_held_q <= '0;
      reject_start_q <= '0;
    end else if (flush) begin
      reject_held_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (handover_fire && sched_out_release_carrier == CARRIER_W'(c)) begin
          reject_held_q[c] <= 1'b1;
          reject_start_q[c] <= sched_out_release_cycle;
        end else if (reject_start_q[c] + RecordCycles == now) begin
          reject_held_q[c] <= 1'b0;
        end
      end
    end
  end

  // Overlap of a window with the list windows and the rejection windows in the table
  function automatic logic overlaps(input logic [CYCLE_W-1:0] a_start,
                                    input logic [CYCLE_W-1:0] a_end,
                                    input logic [CYCLE_W-1:0] b_start,
                                    input logic [CYCLE_W-1:0] b_end);
    return is_before(a_start, b_end) && is_before(b_start, a_end);
  endfunction

  logic take_list_hit;
  logic take_reject_hit;
  logic handover_list_hit;
  logic handover_reject_hit;

  always_comb begin
    take_list_hit = 1'b0;
    take_reject_hit = 1'b0;
    handover_list_hit = 1'b0;
    handover_reject_hit = 1'b0;
    for (int i = 0; i < CARRIERS; i++) begin
      if (window_held[i] && overlaps(take_start, take_end, window_start[i], window_end[i])) begin
        take_list_hit = 1'b1;
      end
      if (reject_held_q[i] && overlaps(take_start, take_end, reject_start_q[i],
                                       reject_start_q[i] + RecordCycles)) begin
        take_reject_hit = 1'b1;
      end
      if (window_held[i] && overlaps(handover_start, handover_start + RecordCycles,
                                     window_start[i], window_end[i])) begin
        handover_list_hit = 1'b1;
      end
      if (reject_held_q[i] && overlaps(handover_start, handover_start + RecordCycles,
                                       reject_start_q[i], reject_start_q[i] + RecordCycles)) begin
        handover_reject_hit = 1'b1;
      end
    end
  end

  // The window rule sees the table of the check cycle, with the window taken and the windows
  // cut in the cycle before
  logic check_window_rule;

  assign check_window_rule = check_valid
                             && (check_reason == REASON_NONE || check_reason == REJECT_WINDOW);

  a_check_window :
  assert property (@(posedge clk) disable iff (reset_active)
    check_window_rule |-> window_hit == take_list_hit);

  a_take_free :
  assert property (@(posedge clk) disable iff (reset_active)
    take_valid |-> !take_list_hit && !take_reject_hit && !list_busy[take_carrier]
                   && (!window_held[take_carrier] || window_end[take_carrier] == now)
                   && take_count != '0 && take_count <= (ATTEMPT_W + 1)'(ATTEMPT_MAX)
                   && take_end == take_start + RecordCycles * CYCLE_W'(take_count));

  // Every list window stays unchanged until its end, apart from a cut to its first record before
  // any of its commands is prepared, and leaves the table exactly at its end
  logic [CARRIERS-1:0] take_here;
  logic [CARRIERS-1:0] taken_q;
  logic [CARRIERS-1:0] kept_q;
  logic [CARRIERS-1:0] ending_q;
  logic [CARRIERS-1:0] cut_q;
  logic [CYCLE_W-1:0] take_start_q;
  logic [CYCLE_W-1:0] take_end_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] kept_start_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] kept_end_q;

  always_comb begin
    for (int i = 0; i < CARRIERS; i++) begin
      take_here[i] = take_valid && take_carrier == CARRIER_W'(i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      kept_q <= '0;
      ending_q <= '0;
      cut_q <= '0;
      take_start_q <= '0;
      take_end_q <= '0;
      kept_start_q <= '0;
      kept_end_q <= '0;
    end else if (flush) begin
      taken_q <= '0;
      kept_q <= '0;
      ending_q <= '0;
      cut_q <= '0;
    end else begin
      take_start_q <= take_start;
      take_end_q <= take_end;
      kept_start_q <= window_start;
      kept_end_q <= window_end;
      for (int i = 0; i < CARRIERS; i++) begin
        taken_q[i] <= take_here[i];
        kept_q[i] <= window_held[i] && !take_here[i] && window_end[i] != now && !cut[i];
        ending_q[i] <= window_held[i] && window_end[i] == now && !take_here[i];
        cut_q[i] <= cut[i];
      end
    end
  end

  for (genvar i = 0; i < CARRIERS; i++) begin : g_window
    a_window_kept :
    assert property (@(posedge clk) disable iff (reset_active)
      kept_q[i] |-> window_held[i] && window_start[i] == kept_start_q[i]
                    && window_end[i] == kept_end_q[i]);

    a_window_freed :
    assert property (@(posedge clk) disable iff (reset_active)
      ending_q[i] |-> !window_held[i]);

    a_window_cut :
    assert property (@(posedge clk) disable iff (reset_active)
      cut[i] |-> window_held[i] && list_busy[i] && !window_near[i] && !take_here[i]);

    a_window_cut_end :
    assert property (@(posedge clk) disable iff (reset_active)
      cut_q[i] |-> window_held[i] && window_end[i] == window_start[i] + RecordCycles);

    a_window_taken :
    assert property (@(posedge clk) disable iff (reset_active)
      taken_q[i] |-> window_held[i] && window_start[i] == take_start_q
                     && window_end[i] == take_end_q);
  end

  // No two windows of the table overlap
  for (genvar i = 0; i < CARRIERS; i++) begin : g_window_i
    for (genvar j = 0; j < CARRIERS; j++) begin : g_window_j
      if (j > i) begin : g_list
        a_window_disjoint :
        assert property (@(posedge clk) disable iff (reset_active)
          window_held[i] && window_held[j]
          |-> !overlaps(window_start[i], window_end[i], window_start[j], window_end[j]));

        a_reject_disjoint :
        assert property (@(posedge clk) disable iff (reset_active)
          reject_held_q[i] && reject_held_q[j]
          |-> !overlaps(reject_start_q[i], reject_start_q[i] + RecordCycles,
                        reject_start_q[j], reject_start_q[j] + RecordCycles));
      end

      a_list_reject_disjoint :
      assert property (@(posedge clk) disable iff (reset_active)
        window_held[i] && reject_held_q[j]
        |-> !overlaps(window_start[i], window_end[i], reject_start_q[j],
                      reject_start_q[j] + RecordCycles));
    end
  end

  // Rejection entries, opened by a check rejection when none waits or the waiting one is
  // handed over in the same cycle, with their earliest release cycle
  logic check_reject;
  logic [CARRIERS-1:0] entry_waiting_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] entry_earliest_q;
  logic [CYCLE_W-1:0] check_earliest;

  assign check_reject = check_valid && check_reason != REASON_NONE;

  always_comb begin
    check_earliest = now + RejectLatency;
    if (check_seen && is_before(check_earliest, check_deadline)) begin
      check_earliest = check_deadline;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_waiting_q <= '0;
      entry_earliest_q <= '0;
    end else if (flush) begin
      entry_waiting_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (check_reject && check_carrier == CARRIER_W'(c)
            && (!entry_waiting_q[c] || handover[c])) begin
          entry_waiting_q[c] <= 1'b1;
          entry_earliest_q[c] <= check_earliest;
        end else if (handover[c]) begin
          entry_waiting_q[c] <= 1'b0;
        end
      end
    end
  end

  // Each entry is handed over on the first cycle at or after its earliest release less
  // OUT_PREP in which its one-record window is free, the port is free and no lower carrier is
  // handed over, and its window starts OUT_PREP later
  logic [CARRIERS-1:0] entry_due;
  logic [CARRIERS-1:0] handover_expected;
  logic handover_free;
  logic [CARRIERS-1:0] records_left_q;
  logic records_late;

  // Lists with a record not yet queued, and whether one of them is late for a hand-over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_left_q <= '0;
    end else if (flush) begin
      records_left_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (take_valid && take_carrier == CARRIER_W'(c)) begin
          records_left_q[c] <= 1'b1;
        end else if (release_fire && !sched_out_release_reject && sched_out_release_last
                     && sched_out_release_carrier == CARRIER_W'(c)) begin
          records_left_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    records_late = 1'b0;
    for (int c = 0; c < CARRIERS; c++) begin
      if (records_left_q[c] && is_before(window_start[c], handover_start + RecordCycles)) begin
        records_late = 1'b1;
      end
    end
  end

  assign handover_free = !handover_list_hit && !handover_reject_hit && !records_late
                         && out_sched_release_ready && !list_present;

  always_comb begin
    logic found;
    found = 1'b0;
    handover_expected = '0;
    for (int c = 0; c < CARRIERS; c++) begin
      entry_due[c] = entry_waiting_q[c] && !is_before(handover_start, entry_earliest_q[c]);
      if (!found && entry_due[c]) begin
        found = 1'b1;
        handover_expected[c] = handover_free;
      end
    end
  end

  a_handover_cycle :
  assert property (@(posedge clk) disable iff (reset_active)
    handover == handover_expected);

  a_handover_command :
  assert property (@(posedge clk) disable iff (reset_active)
    handover != '0 |-> handover_fire && sched_out_release_cycle == handover_start
                       && handover[sched_out_release_carrier]);

  a_handover_only :
  assert property (@(posedge clk) disable iff (reset_active)
    handover_fire |-> handover != '0);

  a_reject_window_free :
  assert property (@(posedge clk) disable iff (reset_active)
    handover_fire |-> !reject_held_q[sched_out_release_carrier]);

  // The record of a list rejected after its check leaves on its deadline, once
  logic [CARRIERS-1:0] cut_open_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] list_deadline_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_open_q <= '0;
      list_deadline_q <= '0;
    end else if (flush) begin
      cut_open_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (take_valid && take_carrier == CARRIER_W'(c)) begin
          list_deadline_q[c] <= take_start;
        end
        if (cut[c]) begin
          cut_open_q[c] <= 1'b1;
        end else if (release_fire && sched_out_release_list_reject
                     && sched_out_release_carrier == CARRIER_W'(c)) begin
          cut_open_q[c] <= 1'b0;
        end
      end
    end
  end

  a_list_reject_record :
  assert property (@(posedge clk) disable iff (reset_active)
    release_fire && sched_out_release_list_reject
    |-> !sched_out_release_reject && cut_open_q[sched_out_release_carrier]
        && sched_out_release_cycle == list_deadline_q[sched_out_release_carrier]
        && sched_out_release_last && sched_out_release_attempt == '0);

  // A list rejection's note leaves for tk_out well within REJECT_LATENCY
  logic [CARRIERS-1:0][5:0] note_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_wait_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        note_wait_q[c] <= list_note_pending[c] ? note_wait_q[c] + 1'b1 : '0;
      end
    end
  end

  for (genvar c = 0; c < CARRIERS; c++) begin : g_note_wait
    a_list_note_wait :
    assert property (@(posedge clk) disable iff (reset_active)
      note_wait_q[c] < 6'(REJECT_LATENCY / 2));
  end

  a_list_reject_in_flight :
  assert property (@(posedge clk) disable iff (reset_active)
    cut_open_q != '0 |-> (cut_open_q & ~list_busy) == '0);

  // The swap of a carrier is held from its trigger to the end of its expansion
  a_swap_hold_trigger :
  assert property (@(posedge clk) disable iff (reset_active)
    llrbuf_sched_trigger_valid |-> sched_regs_expanding[llrbuf_sched_trigger_carrier]);

  a_swap_hold_expand :
  assert property (@(posedge clk) disable iff (reset_active)
    (expanding_list & ~sched_regs_expanding) == '0);

  // Release commands in time order and never early
  // Forget the last release cycle once it lies between 2^30 and 2^31 cycles back. After an
  // idle gap of 2^31 cycles it would compare as ahead of every new release cycle.
  localparam logic [CYCLE_W-1:0] ForgetLow = 32'h4000_0000;
  localparam logic [CYCLE_W-1:0] ForgetHigh = 32'h8000_0000;

  logic release_seen_q;
  logic [CYCLE_W-1:0] release_last_q;
  logic [CYCLE_W-1:0] release_age;

  assign release_age = now - release_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_seen_q <= 1'b0;
      release_last_q <= '0;
    end else if (flush) begin
      release_seen_q <= 1'b0;
    end else if (release_fire) begin
      release_seen_q <= 1'b1;
      release_last_q <= sched_out_release_cycle;
    end else if (release_age >= ForgetLow && release_age < ForgetHigh) begin
      release_seen_q <= 1'b0;
    end
  end

  a_release_order :
  assert property (@(posedge clk) disable iff (reset_active)
    release_fire && release_seen_q |-> is_before(release_last_q, sched_out_release_cycle));

  a_release_not_early :
  assert property (@(posedge clk) disable iff (reset_active)
    release_fire |-> !is_before(now, sched_out_release_cycle - OutPrep));

  a_release_queue_bound :
  assert property (@(posedge clk) disable iff (reset_active)
    release_queue_count <= 3'd4);

  a_reject_last :
  assert property (@(posedge clk) disable iff (reset_active)
    release_fire && sched_out_release_reject |-> sched_out_release_last
    && sched_out_release_attempt == '0 && !sched_out_release_list_reject);

  // One release command per admitted attempt, in attempt order
  logic [CARRIERS-1:0] list_open_q;
  logic [CARRIERS-1:0][ATTEMPT_W:0] list_next_q;
  logic [CARRIERS-1:0][ATTEMPT_W:0] list_count_q;
  logic [ATTEMPT_W:0] release_next;
  logic [ATTEMPT_W:0] release_count;

  assign release_next = list_next_q[sched_out_release_carrier];
  assign release_count = list_count_q[sched_out_release_carrier];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_open_q <= '0;
      list_next_q <= '0;
      list_count_q <= '0;
    end else if (flush) begin
      list_open_q <= '0;
    end else begin
      if (release_fire && !sched_out_release_reject && !sched_out_release_list_reject) begin
        list_next_q[sched_out_release_carrier] <= release_next + 1'b1;
        if (sched_out_release_last) begin
          list_open_q[sched_out_release_carrier] <= 1'b0;
        end
      end
      if (list_plan_commit) begin
        list_open_q[list_plan_carrier] <= 1'b1;
        list_next_q[list_plan_carrier] <= '0;
        list_count_q[list_plan_carrier] <= expand_list_attempt_count;
      end
    end
  end

  a_list_admit_closed :
  assert property (@(posedge clk) disable iff (reset_active)
    list_plan_commit |-> !list_open_q[list_plan_carrier]
                         && window_held[list_plan_carrier] && list_busy[list_plan_carrier]
                         && !window_near[list_plan_carrier]);

  a_release_of_open_list :
  assert property (@(posedge clk) disable iff (reset_active)
    release_fire && !sched_out_release_reject && !sched_out_release_list_reject
    |-> list_open_q[sched_out_release_carrier]
        && {1'b0, sched_out_release_attempt} == release_next
        && sched_out_release_last == (release_next + 1'b1 == release_count));

  // Every trigger ends in exactly one list-done
  logic [CARRIERS-1:0][1:0] trigger_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_open_q <= '0;
    end else if (flush) begin
      trigger_open_q <= '0;
    end else begin
      if (sched_llrbuf_done_valid) begin
        trigger_open_q[sched_llrbuf_done_carrier][sched_llrbuf_done_bank] <= 1'b0;
      end
      if (llrbuf_sched_trigger_valid) begin
        trigger_open_q[llrbuf_sched_trigger_carrier][llrbuf_sched_trigger_bank] <= 1'b1;
      end
    end
  end

  a_trigger_once :
  assert property (@(posedge clk) disable iff (reset_active)
    llrbuf_sched_trigger_valid
    |-> !trigger_open_q[llrbuf_sched_trigger_carrier][llrbuf_sched_trigger_bank]);

  a_done_once :
  assert property (@(posedge clk) disable iff (reset_active)
    sched_llrbuf_done_valid
    |-> trigger_open_q[sched_llrbuf_done_carrier][sched_llrbuf_done_bank]);

`ifndef FORMAL
  // Planned starts, admitted at the commit of their list
  localparam int unsigned Entries = CARRIERS * ATTEMPT_MAX;

  logic [CYCLE_W-1:0] planned_start_q[Entries];
  logic planned_core_q[Entries];
  logic [Entries-1:0] admitted_q;
  logic [1:0] start_fire;
  logic [1:0][STORE_ADDR_W-1:0] start_slot;
  logic [STORE_ADDR_W-1:0] plan_slot;

  assign plan_slot = {plan_check_carrier, 5'd0} + {1'b0, plan_check_carrier, 4'd0}
                     + {2'b0, plan_check_attempt};

  for (genvar k = 0; k < 2; k++) begin : g_start_slot
    assign start_fire[k] = sched_core_start_valid[k] && core_sched_start_ready[k];
    assign start_slot[k] = {sched_core_job[k].carrier, 5'd0}
                           + {1'b0, sched_core_job[k].carrier, 4'd0}
                           + {2'b0, sched_core_job[k].attempt};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_q <= '0;
    end else if (flush) begin
      admitted_q <= '0;
    end else begin
      if (plan_check_valid) begin
        planned_start_q[plan_slot] <= plan_check_start;
        planned_core_q[plan_slot] <= plan_check_core;
      end
      if (list_plan_commit) begin
        for (int a = 0; a < ATTEMPT_MAX; a++) begin
          if (list_plan_valid_map[a]) begin
            admitted_q[int'(list_plan_carrier) * ATTEMPT_MAX + a] <= 1'b1;
          end
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (start_fire[k]) begin
          admitted_q[start_slot[k]] <= 1'b0;
        end
      end
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_start_check
    a_start_admitted :
    assert property (@(posedge clk) disable iff (reset_active)
      start_fire[k] |-> admitted_q[start_slot[k]] && planned_core_q[start_slot[k]] == 1'(k));

    a_start_in_time :
    assert property (@(posedge clk) disable iff (reset_active)
      start_fire[k] |-> !is_before(planned_start_q[start_slot[k]], now));
  end

  // Each core is busy for exactly the predicted length
  for (genvar k = 0; k < 2; k++) begin : g_core_length
    logic armed_q;
    logic [COST_W:0] left_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        armed_q <= 1'b0;
        left_q <= '0;
      end else if (flush) begin
        armed_q <= 1'b0;
      end else if (sched_core_start_valid[k] && core_sched_start_ready[k]) begin
        armed_q <= 1'b1;
        left_q <= {1'b0, sched_core_job[k].predicted};
      end else if (armed_q) begin
        if (left_q == '0) begin
          armed_q <= 1'b0;
        end else begin
          left_q <= left_q - 1'b1;
        end
      end
    end

    a_core_busy :
    assert property (@(posedge clk) disable iff (reset_active)
      armed_q && left_q != '0 |-> core_sched_busy[k]);

    a_core_done :
    assert property (@(posedge clk) disable iff (reset_active)
      armed_q && left_q == '0 |-> !core_sched_busy[k]);
  end
`endif

endmodule : tk_sched_check

bind tk_sched tk_sched_check u_sched_check (
  .clk                         (clk),
  .rst_n                       (rst_n),
  .flush                       (flush),
  .now                         (sched_all_now),
  .llrbuf_sched_trigger_valid  (llrbuf_sched_trigger_valid),
  .llrbuf_sched_trigger_carrier(llrbuf_sched_trigger_carrier),
  .llrbuf_sched_trigger_bank   (llrbuf_sched_trigger_bank),
  .sched_regs_expanding        (sched_regs_expanding),
  .expanding_list              (u_list.list_expand_load || u_list.list_expand_walk
                                ? CARRIERS'(1) << u_list.list_expand_carrier : '0),
  .sched_llrbuf_done_valid     (sched_llrbuf_done_valid),
  .sched_llrbuf_done_carrier   (sched_llrbuf_done_carrier),
  .sched_llrbuf_done_bank      (sched_llrbuf_done_bank),
  .sched_fset_pred_valid       (sched_fset_pred_valid),
  .fset_sched_pred_ready       (fset_sched_pred_ready),
  .sched_fset_pred_key         (sched_fset_pred_key),
  .sched_fset_load_valid       (sched_fset_load_valid),
  .fset_sched_load_ready       (fset_sched_load_ready),
  .sched_fset_load_core        (sched_fset_load_core),
  .sched_fset_load_key         (sched_fset_load_key),
  .sched_rrec_valid            (sched_rrec_valid),
  .rrec_sched_ready            (rrec_sched_ready),
  .sched_rrec_job              (sched_rrec_job),
  .sched_core_start_valid      (sched_core_start_valid),
  .core_sched_start_ready      (core_sched_start_ready),
  .sched_core_job              (sched_core_job),
  .core_sched_busy             (core_sched_busy),
  .sched_out_release_valid     (sched_out_release_valid),
  .out_sched_release_ready     (out_sched_release_ready),
  .sched_out_release_carrier   (sched_out_release_carrier),
  .sched_out_release_attempt   (sched_out_release_attempt),
  .sched_out_release_last      (sched_out_release_last),
  .sched_out_release_reject    (sched_out_release_reject),
  .sched_out_release_cycle     (sched_out_release_cycle),
  .plan_check_valid            (plan_check_valid),
  .plan_check_carrier          (plan_check_carrier),
  .plan_check_attempt          (plan_check_attempt),
  .plan_check_start            (plan_check_start),
  .plan_check_core             (plan_check_core),
  .list_plan_commit            (list_plan_commit),
  .list_plan_carrier           (list_plan_carrier),
  .list_plan_valid_map         (list_plan_valid_map),
  .expand_list_attempt_count   (expand_list_attempt_count),
  .sched_out_ctx_valid         (sched_out_ctx_valid),
  .plan_now                    (u_plan.plan_now_q),
  .release_queue_count         (u_release.fifo_count_q),
  .check_valid                 (u_list.check_valid),
  .check_carrier               (u_list.check.carrier),
  .check_pass                  (u_list.check_pass),
  .check_reason                (u_list.check_reason),
  .check_seen                  (u_list.check.seen),
  .check_deadline              (u_list.check.deadline),
  .list_slot_valid             (u_list.slot_valid_q),
  .window_hit                  (release_list_window_hit),
  .take_valid                  (list_release_take_valid),
  .take_carrier                (list_release_take_carrier),
  .take_start                  (list_release_take_start),
  .take_end                    (list_release_take_end),
  .take_count                  (list_release_take_count),
  .cut                         (list_release_cut),
  .list_busy                   (release_list_busy),
  .window_held                 (u_release.held_q),
  .window_start                (u_release.start_q),
  .window_end                  (u_release.end_q),
  .window_near                 (u_release.near_q),
  .handover                    (release_reject_handover),
  .list_present                (u_release.present),
  .sched_out_release_list_reject(sched_out_release_list_reject),
  .list_note_pending           (u_reject.pending_q)
);
