// Sorter gating checks

module tk_sort_check
  import tk_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    flush,
    input logic                                    core_sort_start,
    input logic                                    crc_sort_halt,
    input logic                                    core_gate_en,
    input logic       [LIST_MAX-1:0]               core_path_gate_en,
    input logic       [LIST_MAX-1:0]               core_path_used,
    input tk_select_t                              sort_core_select,
    input logic       [LIST_MAX-1:0][LIST_MAX-1:0] sort_core_parent_hot,
    input logic       [LIST_MAX-1:0]               slot_enable,
    input logic       [LIST_MAX-1:0]               live_q,
    input logic       [LIST_MAX-1:0]               live_en,
    input logic       [LIST_MAX-1:0]               metric_en,
    input logic       [LIST_MAX-1:0]               x_en,
    input logic                                    step_en,
    input logic                                    start_q,
    input logic                                    pending_q,
    input logic                                    fold_apply,
    input logic                                    cand_phase,
    input logic                                    compare_phase,
    input logic                                    rank_phase,
    input logic                                    select_phase,
    input logic                                    step_apply,
    input logic                                    fold_normalize
);

  logic armed_q = 1'b0;
  logic unused_select;

  assign unused_select = ^{sort_core_select.parent, sort_core_select.bit_value,
                           sort_core_select.erase};

  // Arm the checks after reset.
  // The flag starts at 0, because a run from a random state whose reset input is already
  // low gives no falling edge, and its flip-flops take their reset values only at the
  // first clock edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed_q <= 1'b0;
    else armed_q <= 1'b1;
  end

  // Check that every enable on the core clock has the core gate open
  a_core_gate :
  assert property (@(posedge clk) disable iff (!armed_q)
    (flush || core_sort_start || step_en || start_q || pending_q || fold_apply || cand_phase
     || compare_phase || rank_phase || step_apply || fold_normalize) |-> core_gate_en);

  // Check that the list size of the selection is the job's
  a_used_slots :
  assert property (@(posedge clk) disable iff (!armed_q)
    (cand_phase || rank_phase || select_phase) |-> (slot_enable == core_path_used));

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_slot
    // Check the path clock of every slot
    a_path_gate :
    assert property (@(posedge clk) disable iff (!armed_q)
      (flush || core_sort_start || live_en[l] || metric_en[l] || x_en[l])
      |-> core_path_gate_en[l]);

    // Check that a slot outside the job is written only by the start and the flush, and is
    // never live or the parent of another slot
    a_unused_quiet :
    assert property (@(posedge clk) disable iff (!armed_q)
      !core_path_used[l] |-> !live_en[l] && !metric_en[l] && !x_en[l]);

    a_unused_dead :
    assert property (@(posedge clk) disable iff (!armed_q) !core_path_used[l] |-> !live_q[l]);

    a_unused_select :
    assert property (@(posedge clk) disable iff (!armed_q)
      (sort_core_select.valid && !core_path_used[l]) |->
      !sort_core_select.live[l] && (sort_core_parent_hot[l] == (LIST_MAX'(1) << l)));

    for (genvar c = 0; c < LIST_MAX; c++) begin : g_child
      if (c != l) begin : g_other
        a_unused_parent :
        assert property (@(posedge clk) disable iff (!armed_q)
          (sort_core_select.valid && !core_path_used[l]) |-> !sort_core_parent_hot[c][l]);
      end
    end

    // Check that a halted core writes no path
    a_halt_quiet :
    assert property (@(posedge clk) disable iff (!armed_q)
      crc_sort_halt |-> !live_en[l] && !metric_en[l] && !x_en[l]);
  end

endmodule : tk_sort_check

bind tk_sort tk_sort_check u_sort_check (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .core_sort_start(core_sort_start),
    .crc_sort_halt(crc_sort_halt),
    .core_gate_en(core_gate_en),
    .core_path_gate_en(core_path_gate_en),
    .core_path_used(core_path_used),
    .sort_core_select(sort_core_select),
    .sort_core_parent_hot(sort_core_parent_hot),
    .slot_enable(slot_enable),
    .live_q(live_q),
    .live_en(live_en),
    .metric_en(metric_en),
    .x_en(x_en),
    .step_en(step_en),
    .start_q(start_q),
    .pending_q(pending_q),
    .fold_apply(fold_apply),
    .cand_phase(cand_phase),
    .compare_phase(compare_phase),
    .rank_phase(rank_phase),
    .select_phase(select_phase),
    .step_apply(step_apply),
    .fold_normalize(fold_normalize)
);
