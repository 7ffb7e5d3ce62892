// Partial-sum checks

module tk_psum_check
  import tk_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 flush,
  input logic                                 core_psum_start,
  input tk_op_t                               walk_psum_op_s0,
  input logic                                 crc_psum_halt,
  input logic                                 select_valid,
  input logic [LIST_MAX-1:0][PE_PER_PATH-1:0] psum_llrpe_beta,
  input logic [LIST_W-1:0]                    qptr_q [LIST_MAX][1:CODE_LOG_MAX],
  input logic                                 leaf_q,
  input logic                                 info_q,
  input logic                                 combine_q,
  input logic                                 right_q,
  input logic [CODE_LOG_MAX-1:0]              stage_hot_q,
  input logic [CODE_LOG_MAX-1:0]              target_hot_q,
  input logic [LIST_MAX-1:0][LIST_MAX-1:0]    read_hot_q,
  input logic [LIST_MAX-1:0][LIST_MAX-1:0]    other_hot_q,
  input logic                                 wr_en
);

  tk_op_t op;
  logic armed_q;
  logic write_q;
  logic [CODE_LOG_MAX-1:0] target_q;
  logic op_leaf;
  logic op_select;
  logic [CODE_LOG_MAX-1:0] stage_hot;
  logic [CODE_LOG_MAX-1:0] target_hot;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] read_hot;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] other_hot;

  logic unused_op;

  // Arm the checks after reset. The flag keeps rst_n off the synchronous side.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed_q <= 1'b0;
    else armed_q <= 1'b1;
  end

  // Follow the operation of the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) op <= '0;
    else if (flush) op <= '0;
    else op <= walk_psum_op_s0;
  end

  assign unused_op = ^{op.chunk, op.first, op.leaf, op.info};
  assign op_leaf = op.valid && op.last && (op.op inside {OP_LEAF_FROZEN, OP_LEAF_INFO});
  assign op_select = op.valid && (op.op == OP_LEAF_INFO) && op.last;

  // Decode the operation and pointers again from the current state
  always_comb begin
    for (int t = 1; t <= CODE_LOG_MAX; t++) begin
      stage_hot[t-1] = (op.stage == 4'(t));
      target_hot[t-1] = op_leaf ? (t == 1) : (op.stage == 4'(t - 1));
    end
    for (int l = 0; l < LIST_MAX; l++) begin
      read_hot[l] = LIST_MAX'(1) << l;
      other_hot[l] = LIST_MAX'(1) << l;
      for (int t = 1; t <= CODE_LOG_MAX; t++) begin
        if (op.stage == 4'(t)) read_hot[l] = LIST_MAX'(1) << qptr_q[l][t];
        if (op.stage == 4'(t - 1)) other_hot[l] = LIST_MAX'(1) << qptr_q[l][t];
      end
    end
  end

  // Check the registered decode
  a_decode_leaf: assert property (@(posedge clk) disable iff (!armed_q)
    leaf_q == op_leaf);

  a_decode_info: assert property (@(posedge clk) disable iff (!armed_q)
    op_leaf |-> (info_q == (op.op == OP_LEAF_INFO)));

  a_decode_combine: assert property (@(posedge clk) disable iff (!armed_q)
    combine_q == (op.valid && (op.op == OP_COMBINE)));

  a_decode_stage: assert property (@(posedge clk) disable iff (!armed_q)
    (stage_hot_q == stage_hot) && (right_q == op.right));

  a_decode_target: assert property (@(posedge clk) disable iff (!armed_q)
    op.valid |-> (target_hot_q == target_hot));

  a_read_copy: assert property (@(posedge clk) disable iff (!armed_q)
    read_hot_q == read_hot);

  a_other_copy: assert property (@(posedge clk) disable iff (!armed_q)
    other_hot_q == other_hot);

  // Remember the stage of the last write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      target_q <= '0;
    end else begin
      write_q <= wr_en && !flush && !core_psum_start;
      if (wr_en) target_q <= target_hot_q;
    end
  end

  a_target_onehot: assert property (@(posedge clk) disable iff (!armed_q)
    wr_en |-> $onehot(target_hot_q));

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
    (op.valid && (op.op == OP_G) && !crc_psum_halt) |-> !$isunknown(psum_llrpe_beta));

endmodule : tk_psum_check

bind tk_psum tk_psum_check u_psum_check (
  .clk(clk),
  .rst_n(rst_n),
  .flush(flush),
  .core_psum_start(core_psum_start),
  .walk_psum_op_s0(walk_psum_op_s0),
  .crc_psum_halt(crc_psum_halt),
  .select_valid(sort_core_select.valid),
  .psum_llrpe_beta(psum_llrpe_beta),
  .qptr_q(qptr_q),
  .leaf_q(leaf_q),
  .info_q(info_q),
  .combine_q(combine_q),
  .right_q(right_q),
  .stage_hot_q(stage_hot_q),
  .target_hot_q(target_hot_q),
  .read_hot_q(read_hot_q),
  .other_hot_q(other_hot_q),
  .wr_en(wr_en)
);
