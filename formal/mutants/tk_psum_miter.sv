// Partial sums against their mutated copy

module tk_psum_miter
  import tk_pkg::*;
(
  input logic                              clk,
  input logic                              core_gate_en,
  input logic [LIST_MAX-1:0]               core_path_gate_en,
  input logic [LIST_MAX-1:0]               core_path_used,
  input logic                              core_gate_test,
  input logic                              rst_n,
  input logic                              flush,
  input logic                              core_psum_start,
  input tk_op_t                            walk_psum_op_s0,
  input logic [CODE_LOG_MAX:0]             walk_psum_step_hot_s0,
  input logic                              crc_psum_halt,
  input tk_select_t                        sort_core_select,
  input logic [LIST_MAX-1:0][LIST_MAX-1:0] sort_core_parent_hot,
  input logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] sort_core_node_x
);

  // Both copies run on the free clock. The gates only drop edges in which every flop of their
  // group holds, and the fault moves no enable, so the gated copies agree when these do.
  logic [LIST_MAX-1:0][PE_PER_PATH-1:0] gold_beta;
  logic [LIST_MAX-1:0][PE_PER_PATH-1:0] mutant_beta;

  tk_psum u_gold (
    .clk(clk),
    .clk_core(clk),
    .clk_path({LIST_MAX{clk}}),
    .core_gate_en(core_gate_en),
    .core_path_gate_en(core_path_gate_en),
    .core_path_used(core_path_used),
    .core_gate_test(core_gate_test),
    .rst_n(rst_n),
    .flush(flush),
    .core_psum_start(core_psum_start),
    .walk_psum_op_s0(walk_psum_op_s0),
    .walk_psum_step_hot_s0(walk_psum_step_hot_s0),
    .crc_psum_halt(crc_psum_halt),
    .sort_core_select(sort_core_select),
    .sort_core_parent_hot(sort_core_parent_hot),
    .sort_core_node_x(sort_core_node_x),
    .psum_llrpe_beta(gold_beta)
  );

  tk_psum_mutant u_mutant (
    .clk(clk),
    .clk_core(clk),
    .clk_path({LIST_MAX{clk}}),
    .core_gate_en(core_gate_en),
    .core_path_gate_en(core_path_gate_en),
    .core_path_used(core_path_used),
    .core_gate_test(core_gate_test),
    .rst_n(rst_n),
    .flush(flush),
    .core_psum_start(core_psum_start),
    .walk_psum_op_s0(walk_psum_op_s0),
    .walk_psum_step_hot_s0(walk_psum_step_hot_s0),
    .crc_psum_halt(crc_psum_halt),
    .sort_core_select(sort_core_select),
    .sort_core_parent_hot(sort_core_parent_hot),
    .sort_core_node_x(sort_core_node_x),
    .psum_llrpe_beta(mutant_beta)
  );

`ifdef FORMAL

  // Start from reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Give the memory without reset the same power-up content in both copies
  always_comb begin
    if (init_q) begin
      for (int l = 0; l < LIST_MAX; l++) assume (u_gold.psum_q[l] == u_mutant.psum_q[l]);
    end
  end

  // Compare every output
  always_comb begin
    assert (gold_beta == mutant_beta);
  end

`endif

endmodule : tk_psum_miter
