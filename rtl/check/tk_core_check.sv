// Decoder core checker

module tk_core_check
  import tk_pkg::*;
#(
    localparam int CRC_ROWS = (K_MAX + FAST_SIZE_MAX - 1) / FAST_SIZE_MAX,
    localparam int CRC_ROW_W = $clog2(CRC_ROWS + 1),
    localparam int CRC_ADDR_W = $clog2(2 * CRC_ROWS),
    localparam int SORT_STATE_W = LIST_MAX * (1 + PM_W + 1 + FAST_SIZE_MAX) + NORM_W,
    localparam int CRC_STATE_W = LIST_MAX * (CRC_W + RNTIS + K_MAX),
    localparam int LEAD_W = $clog2(GATE_WAKE_LEAD + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic rst_core_n,
    input logic flush,
    input logic sched_core_start_valid,
    input logic rrec_core_wr_valid,
    input logic fset_core_wr_valid,
    input logic core_sched_start_ready,
    input logic [1:0] job_list_log,
    input logic job_early_term,
    input logic [COST_W-1:0] job_predicted,
    input logic core_out_done_valid,
    input logic [COST_W-1:0] result_measured,
    input logic core_sched_busy,
    input logic sched_core_pending,
    input logic core_gate_en,
    input logic [LIST_MAX-1:0] core_path_gate_en,
    input logic [LIST_MAX-1:0] core_path_used,
    input tk_core_result_t core_out_result,
    input logic op_valid,
    input tk_op_e op_kind,
    input logic op_first,
    input logic op_last,
    input logic [CODE_LOG_MAX-1:0] op_leaf,
    input logic [3:0] op_stage,
    input logic [CHUNK_W-1:0] op_chunk,
    input tk_phase_e op_phase,
    input logic [STEP_W-1:0] op_step,
    input logic op_crc,
    input logic op_right,
    input logic [3:0] walk_core_code_log,
    input logic walk_core_end,
    input logic [CODE_LOG_MAX:0] walk_step_hot,
    input logic [3:0] walk_step_stage,
    input tk_select_t sort_core_select,
    input logic [LIST_MAX-1:0][LIST_MAX-1:0] sort_core_parent_hot,
    input logic [LIST_MAX-1:0] sort_crc_live,
    input logic [LIST_MAX-1:0][PM_W-1:0] sort_crc_metric,
    input logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] sort_core_node_x,
    input logic [2*LIST_MAX-1:0] sort_cand_valid,
    input logic [2*LIST_MAX-1:0] sort_survive,
    input logic [LIST_MAX-1:0] crc_sort_fail,
    input logic crc_core_halt,
    input logic result_found,
    input logic [RNTI_IDX_W-1:0] result_rnti_index,
    input logic [REL_W-1:0] result_metric,
    input logic [K_MAX-1:0] result_bits,
    input logic winner_pick,
    input logic [LIST_MAX-1:0] winner,
    input logic [SORT_STATE_W-1:0] sort_state,
    input logic crc_column_read,
    input logic [FAST_SIZE_MAX-1:0] crc_column_used,
    input logic [FAST_SIZE_MAX-1:0][CRC_ROW_W-1:0] crc_column_row,
    input logic [FAST_SIZE_MAX-1:0][CRC_ADDR_W-1:0] crc_column_raddr,
    input logic [K_W-1:0] crc_set_k,
    input logic [K_MAX-1:0][K_W-1:0] crc_inverse,
    input logic crc_bits_load,
    input logic crc_bits_found,
    input logic [CRC_STATE_W-1:0] crc_state
);

  logic start;
  logic running_q;
  logic [COST_W-1:0] predicted_q;
  logic [COST_W-1:0] elapsed_q;
  logic early_term_q;
  logic [LIST_MAX-1:0] slot_allowed_q;
  logic leaf_op;
  logic fast_op;
  logic node_op;
  logic node_end;
  logic identity_select;
  logic fold;
  logic fold_q;
  logic halt_q;
  logic [SORT_STATE_W-1:0] sort_state_q;
  logic [CRC_STATE_W-1:0] crc_state_q;
  logic reset_active;
  logic in_reset;
  logic rank_op;
  logic unused_bits;
  logic [LEAD_W-1:0] pending_run_q;
  logic pending_lead;
  logic gate_closed_q;
  logic path_held_q;
  tk_core_result_t result_q;
  logic [LIST_MAX-1:0] path_used_q;

  assign start = sched_core_start_valid && core_sched_start_ready;
  assign unused_bits = ^sort_core_select.bit_value;
  assign leaf_op = op_valid && (op_kind inside {OP_LEAF_FROZEN, OP_LEAF_INFO});
  assign fast_op = op_valid && (op_kind inside {OP_RATE0, OP_REP, OP_RATE1, OP_SPC});
  assign node_op = leaf_op || fast_op;
  assign node_end = node_op && op_last;
  assign identity_select = sort_core_select.valid &&
      (((op_kind inside {OP_LEAF_INFO, OP_REP}) && op_crc) ||
       ((op_kind == OP_SPC) && (op_step == '0)));
  assign fold = (sort_core_select.valid && (op_kind inside {OP_LEAF_INFO, OP_REP})) ||
      (op_valid && !crc_core_halt && (op_kind inside {OP_RATE1, OP_SPC}) &&
       (op_phase == PH_COMMIT));
  assign reset_active = !rst_n || flush;
  assign in_reset = !rst_n;
  assign rank_op = op_valid && !crc_core_halt && (op_phase == PH_RANK);

  // Track the running attempt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      predicted_q <= '0;
      elapsed_q <= '0;
      early_term_q <= 1'b0;
      slot_allowed_q <= '0;
    end else if (flush) begin
      running_q <= 1'b0;
      elapsed_q <= '0;
    end else if (start) begin
      running_q <= 1'b1;
      predicted_q <= job_predicted;
      elapsed_q <= COST_W'(1);
      early_term_q <= job_early_term;
      for (int l = 0; l < LIST_MAX; l++) begin
        slot_allowed_q[l] <= (l < (1 << job_list_log));
      end
    end else if (running_q) begin
      elapsed_q <= elapsed_q + COST_W'(1);
      if (core_out_done_valid) begin
        running_q <= 1'b0;
      end
    end
  end

  // Count the cycles that the pending flag has been high before this one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_run_q <= '0;
    end else if (!sched_core_pending) begin
      pending_run_q <= '0;
    end else if (!pending_lead) begin
      pending_run_q <= pending_run_q + LEAD_W'(1);
    end
  end

  assign pending_lead = (pending_run_q == LEAD_W'(GATE_WAKE_LEAD));

  // Keep the gate state of the cycle before
  always_ff @(posedge clk) begin
    gate_closed_q <= !core_gate_en && !in_reset;
    path_held_q <= !start && !flush && !in_reset;
    result_q <= core_out_result;
    path_used_q <= core_path_used;
  end

  // Check that the subsystem wakes the core ahead of every start
  a_pending_at_start :
  assert property (@(posedge clk) disable iff (reset_active)
    start |-> sched_core_pending && pending_lead);

  // Gate control
  a_gate_on_flush :
  assert property (@(posedge clk) disable iff (in_reset) flush |-> core_gate_en);

  a_gate_on_start :
  assert property (@(posedge clk) disable iff (in_reset) start |-> core_gate_en);

  a_gate_while_busy :
  assert property (@(posedge clk) disable iff (in_reset)
    (core_sched_busy || core_out_done_valid) |-> core_gate_en);

  a_gate_closed_idle :
  assert property (@(posedge clk) disable iff (in_reset)
    !(sched_core_pending || start || core_sched_busy || core_out_done_valid || flush) |->
      !core_gate_en);

  a_path_used :
  assert property (@(posedge clk) disable iff (reset_active)
    running_q |-> (core_path_used == slot_allowed_q));

  a_path_used_held :
  assert property (@(posedge clk) disable iff (in_reset)
    path_held_q |-> (core_path_used == path_used_q));

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_path_gate
    a_path_in_core :
    assert property (@(posedge clk) disable iff (in_reset) core_path_gate_en[l] |-> core_gate_en);

    a_path_pending :
    assert property (@(posedge clk) disable iff (in_reset)
      ((sched_core_pending && !core_sched_busy) || flush) |-> core_path_gate_en[l]);

    // A path of the running job stays open until every path has failed
    a_path_running :
    assert property (@(posedge clk) disable iff (reset_active)
      (running_q && slot_allowed_q[l] && !crc_core_halt) |-> core_path_gate_en[l]);

    // Slots at or above the list size, and every slot of a halted core, stay closed
    a_path_closed :
    assert property (@(posedge clk) disable iff (reset_active)
      (!(sched_core_pending && !core_sched_busy) && !flush &&
       (!slot_allowed_q[l] || crc_core_halt || !running_q)) |->
        !core_path_gate_en[l]);
  end

  // Keep the outcome that tk_out takes while the core clock is stopped
  a_result_held :
  assert property (@(posedge clk) disable iff (in_reset)
    gate_closed_q |-> (core_out_result == result_q));

  // Check that nothing reaches the core in its retimed reset cycle
  a_quiet_in_retimed_reset :
  assert property (@(posedge clk) disable iff (in_reset)
    !rst_core_n |-> !(sched_core_start_valid || rrec_core_wr_valid || fset_core_wr_valid));

  // Start handshake
  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (reset_active)
    core_sched_start_ready == !core_sched_busy);

  a_start_only_idle :
  assert property (@(posedge clk) disable iff (reset_active) start |-> !running_q);

  a_busy_while_running :
  assert property (@(posedge clk) disable iff (reset_active) core_sched_busy == running_q);

  // Done timing and result
  a_done_on_prediction :
  assert property (@(posedge clk) disable iff (reset_active)
    core_out_done_valid |-> running_q && (elapsed_q == predicted_q));

  a_done_not_late :
  assert property (@(posedge clk) disable iff (reset_active)
    running_q && (elapsed_q == predicted_q) |-> core_out_done_valid);

  a_measured :
  assert property (@(posedge clk) disable iff (reset_active)
    core_out_done_valid |-> result_measured == predicted_q);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (reset_active)
    core_out_done_valid |=> !core_out_done_valid);

  a_walk_end_before_done :
  assert property (@(posedge clk) disable iff (reset_active)
    walk_core_end |-> ##3 core_out_done_valid);

  // Live paths stay within the list size
  a_live_bound :
  assert property (@(posedge clk) disable iff (reset_active)
    running_q |-> (sort_crc_live & ~slot_allowed_q) == '0);

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_parent
    a_parent_hot :
    assert property (@(posedge clk) disable iff (reset_active)
      sort_core_select.valid |->
        (sort_core_parent_hot[l] == (LIST_MAX'(1) << sort_core_select.parent[l])));
  end

  a_select_bound :
  assert property (@(posedge clk) disable iff (reset_active)
    sort_core_select.valid |-> (sort_core_select.live & ~slot_allowed_q) == '0);

  a_halt_needs_early_term :
  assert property (@(posedge clk) disable iff (reset_active)
    crc_core_halt |-> running_q && early_term_q);

  // A halted core holds its selection idle and writes no path state
  always_ff @(posedge clk) begin
    halt_q <= crc_core_halt && !reset_active && !start;
    sort_state_q <= sort_state;
    crc_state_q <= crc_state;
  end

  a_halt_select_idle :
  assert property (@(posedge clk) disable iff (reset_active)
    crc_core_halt |-> !sort_core_select.valid);

  // Compare with x as a value, because path state of slots at or above the job's L is never
  // written and stays x from power-up
  a_halt_no_write :
  assert property (@(posedge clk) disable iff (reset_active)
    halt_q |-> (sort_state === sort_state_q) && (crc_state === crc_state_q));

  // Steps that split nothing keep every slot where it is
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_identity
    a_identity_parent :
    assert property (@(posedge clk) disable iff (reset_active)
      identity_select |->
        ((sort_core_select.parent[l] == LIST_W'(l)) && (sort_core_select.live == sort_crc_live)));
  end

  a_erase_only_crc_leaf :
  assert property (@(posedge clk) disable iff (reset_active)
    (sort_core_select.valid && !((op_kind == OP_LEAF_INFO) && op_crc)) |->
      (sort_core_select.erase == '0));

  // Fails come only in the cycle after a fold, from live paths, and never
  // meet the forming of candidates or a metric write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_q <= 1'b0;
    end else begin
      fold_q <= fold && !flush;
    end
  end

  a_fail_after_fold :
  assert property (@(posedge clk) disable iff (reset_active)
    (crc_sort_fail != '0) |-> fold_q && ((crc_sort_fail & ~sort_crc_live) == '0));

  a_fail_not_in_candidates :
  assert property (@(posedge clk) disable iff (reset_active)
    (crc_sort_fail != '0) |->
      !(op_valid && ((op_phase inside {PH_CAND, PH_RANK, PH_SEL, PH_COMMIT}) ||
                     (op_kind == OP_LEAF_FROZEN))));

  // The compare stage keeps exactly L candidates, or all when there are fewer
  a_survivor_count :
  assert property (@(posedge clk) disable iff (reset_active)
    rank_op |->
      ($countones(sort_survive) == (($countones(sort_cand_valid) > $countones(slot_allowed_q)) ?
                                    $countones(slot_allowed_q) : $countones(sort_cand_valid))));

  a_survivor_valid :
  assert property (@(posedge clk) disable iff (reset_active)
    rank_op |-> ((sort_survive & ~sort_cand_valid) == '0));

  // Pruning and normalization land in the cycle after a leaf or a node
  a_node_gap :
  assert property (@(posedge clk) disable iff (reset_active) node_end |=> !node_op);

  // The winner is the live path of least metric, the lower slot on a tie
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_winner
    a_winner_best :
    assert property (@(posedge clk) disable iff (reset_active)
      (winner_pick && winner[l]) |->
        sort_crc_live[l] && ($countones(
        winner
    ) == 1));

    for (genvar j = 0; j < LIST_MAX; j++) begin : g_other
      if (j < l) begin : g_lower
        a_winner_lower :
        assert property (@(posedge clk) disable iff (reset_active)
          (winner_pick && winner[l] && sort_crc_live[j]) |->
            (sort_crc_metric[j] > sort_crc_metric[l]));
      end else if (j > l) begin : g_upper
        a_winner_upper :
        assert property (@(posedge clk) disable iff (reset_active)
          (winner_pick && winner[l] && sort_crc_live[j]) |->
            (sort_crc_metric[j] >= sort_crc_metric[l]));
      end
    end
  end

  a_winner_found :
  assert property (@(posedge clk) disable iff (reset_active)
    winner_pick |-> ((winner != '0) == (sort_crc_live != '0)));

  // A result that was not found carries nothing
  a_not_found_empty :
  assert property (@(posedge clk) disable iff (reset_active)
    (core_out_done_valid && !result_found) |->
      ((result_rnti_index == '0) && (result_metric == '0) && (result_bits == '0)));

  // Operation stream
  a_op_first :
  assert property (@(posedge clk) disable iff (reset_active)
    op_valid |-> (op_first == (op_chunk == '0)));

  a_op_chunks :
  assert property (@(posedge clk) disable iff (reset_active)
    (op_valid && !op_last && !start) |=>
      (op_valid && (op_kind == $past(
      op_kind
  )) && (op_stage == $past(
      op_stage
  )) && (op_chunk == $past(
      op_chunk
  ) + CHUNK_W'(1))));

  a_op_stage :
  assert property (@(posedge clk) disable iff (reset_active)
    op_valid |->
      ((op_kind inside {OP_F, OP_G}) ? ((op_stage >= 4'd1) && (op_stage <= walk_core_code_log)) :
       (op_kind inside {OP_COMBINE, OP_RATE0}) ?
         ((op_stage >= 4'd1) && (op_stage < walk_core_code_log)) :
       (op_kind inside {OP_REP, OP_RATE1}) ?
         ((op_stage >= 4'd1) && (op_stage <= 4'(FAST_STAGE_MAX)) &&
          (op_stage < walk_core_code_log)) :
       (op_kind == OP_SPC) ?
         ((op_stage >= 4'd2) && (op_stage <= 4'(FAST_STAGE_MAX)) &&
          (op_stage < walk_core_code_log)) :
       (op_kind inside {OP_LEAF_FROZEN, OP_LEAF_INFO}) ? (op_stage == 4'd0) : 1'b0));

  a_crc_kind :
  assert property (@(posedge clk) disable iff (reset_active)
    (op_valid && op_crc) |-> (op_kind inside {OP_LEAF_INFO, OP_REP, OP_RATE1}));

  a_leaf_right :
  assert property (@(posedge clk) disable iff (reset_active) leaf_op |-> (op_right == op_leaf[0]));

  a_code_log :
  assert property (@(posedge clk) disable iff (reset_active)
    op_valid |-> ((walk_core_code_log >= 4'(CODE_LOG_MIN))
                  && (walk_core_code_log <= 4'(CODE_LOG_MAX))));

  a_start_idle :
  assert property (@(posedge clk) disable iff (reset_active) start |-> !op_valid);

  // The one-hot stage that the copy selects use names the stepped operation's stage
  a_step_hot :
  assert property (@(posedge clk) disable iff (reset_active)
    walk_step_hot == ((CODE_LOG_MAX + 1)'(1) << walk_step_stage));

  // Keep array reads in range where their values are used. The indices are
  // wider than the arrays, and a read past the end is x in simulation and any
  // value after synthesis.

  // Check the walk's child and parent lookups
  a_walk_child_index :
  assert property (@(posedge clk) disable iff (reset_active)
    (op_valid && op_last && (op_kind inside {OP_F, OP_G})) |->
      ((op_stage >= 4'd1) && (op_stage <= 4'(CODE_LOG_MAX))));

  a_walk_parent_index :
  assert property (@(posedge clk) disable iff (reset_active)
    (op_valid && op_last && !(op_kind inside {OP_F, OP_G})) |-> (op_stage < 4'(CODE_LOG_MAX)));

  // Check the CRC column reads of every bank
  for (genvar b = 0; b < FAST_SIZE_MAX; b++) begin : g_column
    a_crc_column_address :
    assert property (@(posedge clk) disable iff (reset_active)
      crc_column_read |-> (crc_column_raddr[b] < CRC_ADDR_W'(2 * CRC_ROWS)));

    // Rows are clamped to the last one of the slot, which a used column must never need
    a_crc_column_row :
    assert property (@(posedge clk) disable iff (reset_active)
      (crc_column_read && crc_column_used[b]) |-> (crc_column_row[b] < CRC_ROW_W'(CRC_ROWS)));

    a_crc_column_below_k :
    assert property (@(posedge clk) disable iff (reset_active)
      (crc_column_read && crc_column_used[b]) |->
        ((int'(crc_column_row[b]) * FAST_SIZE_MAX + b) < int'(crc_set_k)));
  end

  // Check the inverted marks that carry the result bits
  function automatic logic inverse_below(input logic [K_W-1:0] k,
                                         input logic [K_MAX-1:0][K_W-1:0] inverse,
                                         input logic [K_W-1:0] limit);
    logic below;
    below = 1'b1;
    for (int m = 0; m < K_MAX; m++) begin
      if ((K_W'(m) < k) && ($isunknown(inverse[m]) || (inverse[m] >= limit))) begin
        below = 1'b0;
      end
    end
    return below;
  endfunction

  a_crc_inverse_index :
  assert property (@(posedge clk) disable iff (reset_active)
    (crc_bits_load && crc_bits_found) |-> inverse_below(crc_set_k, crc_inverse, K_W'(K_MAX)));

  a_crc_inverse_below_k :
  assert property (@(posedge clk) disable iff (reset_active)
    (crc_bits_load && crc_bits_found) |-> inverse_below(crc_set_k, crc_inverse, crc_set_k));

`ifndef FORMAL
  // Every SPC codeword keeps even parity and leaves its first leaf frozen
  always_ff @(posedge clk) begin
    if (!reset_active && op_valid && !crc_core_halt && (op_kind == OP_SPC) &&
        (op_phase == PH_COMMIT)) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        if (sort_crc_live[l]) begin
          a_spc_parity :
          assert (^sort_core_node_x[l] == 1'b0)
          else $error("slot %0d leaf %0d: SPC codeword of odd parity", l, op_leaf);
        end
      end
    end
  end
`endif

endmodule : tk_core_check

bind tk_core tk_core_check u_core_check (
    .clk(clk),
    .rst_n(rst_n),
    .rst_core_n(rst_core_n),
    .flush(flush),
    .sched_core_start_valid(sched_core_start_valid),
    .rrec_core_wr_valid(rrec_core_wr_valid),
    .fset_core_wr_valid(fset_core_wr_valid),
    .core_sched_start_ready(core_sched_start_ready),
    .job_list_log(sched_core_job.list_log),
    .job_early_term(sched_core_job.early_term),
    .job_predicted(sched_core_job.predicted),
    .core_out_done_valid(core_out_done_valid),
    .result_measured(core_out_result.measured),
    .core_sched_busy(core_sched_busy),
    .sched_core_pending(sched_core_pending),
    .core_gate_en(core_gate_en),
    .core_path_gate_en(core_path_gate_en),
    .core_path_used(core_path_used),
    .core_out_result(core_out_result),
    .op_valid(walk_core_op_s1.valid),
    .op_kind(walk_core_op_s1.op),
    .op_first(walk_core_op_s1.first),
    .op_last(walk_core_op_s1.last),
    .op_leaf(walk_core_op_s1.leaf),
    .op_stage(walk_core_op_s1.stage),
    .op_chunk(walk_core_op_s1.chunk),
    .op_phase(walk_core_op_s1.phase),
    .op_step(walk_core_op_s1.step),
    .op_crc(walk_core_op_s1.crc),
    .op_right(walk_core_op_s1.right),
    .walk_core_code_log(walk_core_code_log),
    .walk_core_end(walk_core_end),
    .walk_step_hot(walk_core_step_hot_s0),
    .walk_step_stage(u_walk.op_step.stage),
    .sort_core_select(sort_core_select),
    .sort_core_parent_hot(sort_core_parent_hot),
    .sort_crc_live(sort_crc_live),
    .sort_crc_metric(sort_crc_metric),
    .sort_core_node_x(sort_core_node_x),
    .sort_cand_valid(u_sort.cand_valid_q),
    .sort_survive(u_sort.survive_q),
    .crc_sort_fail(crc_sort_fail),
    .crc_core_halt(crc_core_halt),
    .result_found(core_out_result.found),
    .result_rnti_index(core_out_result.rnti_index),
    .result_metric(core_out_result.metric),
    .result_bits(core_out_result.bits),
    .winner_pick(u_crc.end_d1_q),
    .winner(u_crc.winner),
    .sort_state({u_sort.live_q, u_sort.metric_q, u_sort.flipped_q, u_sort.x_q, u_sort.norm_q}),
    .crc_column_read(u_crc.u_set.node_read),
    .crc_column_used(u_crc.u_set.bank_used),
    .crc_column_row(u_crc.u_set.bank_row),
    .crc_column_raddr(u_crc.u_set.bank_raddr),
    .crc_set_k(u_crc.set_crc_k),
    .crc_inverse(u_crc.set_crc_inverse),
    .crc_bits_load(u_crc.end_d2_q),
    .crc_bits_found(u_crc.found_q),
    .crc_state({u_crc.syndrome_q, u_crc.mask_q, u_crc.decided_q})
);
