// Partial-sum checks

module tk_psum_check
  import tk_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 flush,
  input logic                                 core_psum_start,
  input logic                                 op_valid,
  input tk_op_e                               op_kind,
  input logic                                 op_last,
  input logic                                 crc_psum_halt,
  input logic                                 select_valid,
  input logic [LIST_MAX-1:0][PE_PER_PATH-1:0] psum_llrpe_beta,
  input logic [LIST_W-1:0]                    qptr_q [LIST_MAX][1:CODE_LOG_MAX],
  input logic [CODE_LOG_MAX-1:0]              target_hot,
  input logic                                 wr_en
);

  logic armed_q;
  logic write_q;
  logic [CODE_LOG_MAX-1:0] target_q;
  logic op_select;

  assign op_select = op_valid && (op_kind == OP_LEAF_INFO) && op_last;

  // Arm the checks after reset. The flag keeps rst_n off the synchronous side.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed_q <= 1'b0;
    else armed_q <= 1'b1;
  end

  // Remember the stage of the last write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      target_q <= '0;
    end else begin
      write_q <= wr_en && !flush && !core_psum_start;
      if (wr_en) target_q <= target_hot;
    end
  end

  a_target_onehot: assert property (@(posedge clk) disable iff (!armed_q)
    wr_en |-> $onehot(target_hot));

  // Check that no other slot points at a copy just written
  for (genvar t = 1; t <= CODE_LOG_MAX; t++) begin : g_stage
    for (genvar l = 0; l < LIST_MAX; l++) begin : g_slot
      for (genvar c = 0; c < LIST_MAX; c++) begin : g_copy
        if (l != c) begin : g_other
          a_ptr_private: assert property (@(posedge clk) disable iff (!armed_q)
            (write_q && target_q[t-1]) |-> (qptr_q[l][t] != LIST_W'(c)));
        end
      end
    end
  end

  // Check the selection timing and the G read
  a_select_slot: assert property (@(posedge clk) disable iff (!armed_q)
    select_valid |-> op_select);

  a_select_given: assert property (@(posedge clk) disable iff (!armed_q)
    (op_select && !crc_psum_halt) |-> select_valid);

  a_beta_known: assert property (@(posedge clk) disable iff (!armed_q)
    (op_valid && (op_kind == OP_G) && !crc_psum_halt) |-> !$isunknown(psum_llrpe_beta));

endmodule : tk_psum_check

bind tk_psum tk_psum_check u_psum_check (
  .clk(clk),
  .rst_n(rst_n),
  .flush(flush),
  .core_psum_start(core_psum_start),
  .op_valid(walk_psum_op_s1.valid),
  .op_kind(walk_psum_op_s1.op),
  .op_last(walk_psum_op_s1.last),
  .crc_psum_halt(crc_psum_halt),
  .select_valid(sort_core_select.valid),
  .psum_llrpe_beta(psum_llrpe_beta),
  .qptr_q(qptr_q),
  .target_hot(target_hot),
  .wr_en(wr_en)
);
