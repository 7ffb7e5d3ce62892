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
  input logic                                   list_release_insert_list,
  input logic                                   window_insert_reject,
  input logic [CARRIER_W-1:0]                   window_insert_carrier,
  input logic [CARRIER_W-1:0]                   list_release_carrier,
  input logic [ATTEMPT_W:0]                     list_release_query_count,
  input logic                                   sched_out_ctx_valid,
  input logic [CYCLE_W-1:0]                     plan_now,
  input logic [2:0]                             release_queue_count,
  input logic [2*CARRIERS-1:0]                  window_held,
  input logic [2*CARRIERS-1:0][CYCLE_W-1:0]     window_start,
  input logic [2*CARRIERS-1:0][CYCLE_W-1:0]     window_end,
  input logic [CARRIERS-1:0]                    reject_new,
  input logic [CARRIERS-1:0]                    reject_note_new,
  input logic [CARRIERS-1:0][2:0]               reject_note_count,
  input logic [CARRIERS-1:0][2:0]               reject_count_next,
  input logic [CARRIERS-1:0]                    list_slot_valid,
  input logic [CARRIER_W-1:0]                   check_carrier,
  input logic                                   check_pass
);

  localparam int unsigned Slots = 2 * CARRIERS;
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

  // A list that passed its check is the only one of its carrier
  a_check_one_list :
  assert property (@(posedge clk) disable iff (reset_active)
    check_pass |-> !list_slot_valid[check_carrier]);

  // A rejection record opens only where none waits, and counts never overflow
  for (genvar c = 0; c < CARRIERS; c++) begin : g_reject_note
    a_reject_new_once :
    assert property (@(posedge clk) disable iff (reset_active)
      reject_new[c] |-> !reject_note_new[c]);

    a_reject_count_room :
    assert property (@(posedge clk) disable iff (reset_active)
      reject_count_next[c] >= reject_note_count[c]);
  end

  // Windows never overlap, and none leaves the table before its end
  for (genvar i = 0; i < Slots; i++) begin : g_window_i
    for (genvar j = i + 1; j < Slots; j++) begin : g_window_j
      a_window_disjoint :
      assert property (@(posedge clk) disable iff (reset_active)
        window_held[i] && window_held[j]
        |-> !(is_before(window_start[i], window_end[j])
              && is_before(window_start[j], window_end[i])));
    end
  end

  logic window_insert;
  logic [$clog2(Slots)-1:0] window_insert_slot;

  assign window_insert = list_release_insert_list || window_insert_reject;
  assign window_insert_slot = window_insert_reject ? {1'b1, window_insert_carrier}
                              : {1'b0, list_release_carrier};

  a_window_insert_free :
  assert property (@(posedge clk) disable iff (reset_active)
    window_insert |-> !window_held[window_insert_slot] || window_end[window_insert_slot] == now);

  // Every window starts well after its insertion, so a rejection window can leave the table
  // when its record is taken
  a_window_insert_ahead :
  assert property (@(posedge clk) disable iff (reset_active)
    window_insert |=> !is_before(window_start[$past(window_insert_slot)],
                                 now + OutPrep + OutPrep));

  // The swap of a carrier is held from its trigger to the end of its expansion
  a_swap_hold_trigger :
  assert property (@(posedge clk) disable iff (reset_active)
    llrbuf_sched_trigger_valid |-> sched_regs_expanding[llrbuf_sched_trigger_carrier]);

  a_swap_hold_expand :
  assert property (@(posedge clk) disable iff (reset_active)
    (expanding_list & ~sched_regs_expanding) == '0);

  // Release commands in time order and never early
  logic release_fire;
  logic release_seen_q;
  logic [CYCLE_W-1:0] release_last_q;

  assign release_fire = sched_out_release_valid && out_sched_release_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_seen_q <= 1'b0;
      release_last_q <= '0;
    end else if (flush) begin
      release_seen_q <= 1'b0;
    end else if (release_fire) begin
      release_seen_q <= 1'b1;
      release_last_q <= sched_out_release_cycle;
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
    && sched_out_release_attempt == '0);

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
      if (release_fire && !sched_out_release_reject) begin
        list_next_q[sched_out_release_carrier] <= release_next + 1'b1;
        if (sched_out_release_last) begin
          list_open_q[sched_out_release_carrier] <= 1'b0;
        end
      end
      if (list_release_insert_list) begin
        list_open_q[list_release_carrier] <= 1'b1;
        list_next_q[list_release_carrier] <= '0;
        list_count_q[list_release_carrier] <= list_release_query_count;
      end
    end
  end

  a_list_admit_closed :
  assert property (@(posedge clk) disable iff (reset_active)
    list_release_insert_list |-> !list_open_q[list_release_carrier]);

  a_release_of_open_list :
  assert property (@(posedge clk) disable iff (reset_active)
    release_fire && !sched_out_release_reject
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
  .list_release_insert_list    (list_release_insert_list),
  .window_insert_reject        (u_release.insert_reject),
  .window_insert_carrier       (u_release.gap_carrier_q),
  .list_release_carrier        (list_release_carrier),
  .list_release_query_count    (list_release_query_count),
  .sched_out_ctx_valid         (sched_out_ctx_valid),
  .plan_now                    (u_plan.plan_now_q),
  .release_queue_count         (u_release.fifo_count_q),
  .window_held                 (u_release.held_q),
  .window_start                (u_release.start_q),
  .window_end                  (u_release.end_q),
  .reject_new                  (u_reject.new_now),
  .reject_note_new             (u_reject.note_new_q),
  .reject_note_count           (u_reject.note_count_q),
  .reject_count_next           (u_reject.has_count),
  .list_slot_valid             (u_list.slot_valid_q),
  .check_carrier               (u_list.check.carrier),
  .check_pass                  (u_list.check_pass)
);
