// Walk against its mutated copy

module tk_walk_miter
  import tk_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  core_walk_start,
    input logic [           1:0] core_walk_list_log,
    input logic                  fset_core_wr_valid,
    input logic [SET_ADDR_W-1:0] fset_core_wr_addr,
    input logic [  RECORD_W-1:0] fset_core_wr_data
);

  localparam int MAP_WORDS = (CODE_MAX + 63) / 64;

  tk_op_t gold_op_s0, mutant_op_s0;
  tk_op_t gold_step_s0, mutant_step_s0;
  tk_op_t gold_op_s1, mutant_op_s1;
  logic [3:0] gold_code_log, mutant_code_log;
  logic gold_end, mutant_end;
  logic gold_busy, mutant_busy;

  tk_walk u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .core_walk_start(core_walk_start),
      .core_walk_list_log(core_walk_list_log),
      .fset_core_wr_valid(fset_core_wr_valid),
      .fset_core_wr_addr(fset_core_wr_addr),
      .fset_core_wr_data(fset_core_wr_data),
      .walk_core_op_s0(gold_op_s0),
      .walk_core_step_s0(gold_step_s0),
      .walk_core_op_s1(gold_op_s1),
      .walk_core_code_log(gold_code_log),
      .walk_core_end(gold_end),
      .walk_core_busy(gold_busy)
  );

  tk_walk_mutant u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .core_walk_start(core_walk_start),
      .core_walk_list_log(core_walk_list_log),
      .fset_core_wr_valid(fset_core_wr_valid),
      .fset_core_wr_addr(fset_core_wr_addr),
      .fset_core_wr_data(fset_core_wr_data),
      .walk_core_op_s0(mutant_op_s0),
      .walk_core_step_s0(mutant_step_s0),
      .walk_core_op_s1(mutant_op_s1),
      .walk_core_code_log(mutant_code_log),
      .walk_core_end(mutant_end),
      .walk_core_busy(mutant_busy)
  );

`ifdef FORMAL

  // Start from reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Track the fill slot and the map words written into each slot since reset
  logic fill_q;
  logic [1:0][MAP_WORDS:1] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
      written_q <= '0;
    end else begin
      for (int w = 1; w <= MAP_WORDS; w++) begin
        if (fset_core_wr_valid && fset_core_wr_addr == SET_ADDR_W'(SET_WORD_FROZEN + w - 1)) begin
          written_q[fill_q][w] <= 1'b1;
        end
      end
      if (flush) fill_q <= 1'b0;
      else if (core_walk_start) fill_q <= ~fill_q;
    end
  end

  // Start only on a slot whose frozen map has been loaded
  always_comb begin
    if (rst_n && core_walk_start) assume (&written_q[fill_q]);
  end

  // Compare every output
  always_comb begin
    assert (gold_op_s0 == mutant_op_s0);
    assert (gold_step_s0 == mutant_step_s0);
    assert (gold_op_s1 == mutant_op_s1);
    assert (gold_code_log == mutant_code_log);
    assert (gold_end == mutant_end);
    assert (gold_busy == mutant_busy);
  end

`endif

endmodule : tk_walk_miter
