// Partial-sum checks

module tk_psum_check
  import tk_pkg::*;
#(
  localparam int PSUM_TOP = CODE_MAX + CODE_MAX / 2
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 flush,
  input logic                                 core_psum_start,
  input tk_op_t                               walk_psum_op_s0,
  input logic                                 crc_psum_halt,
  input tk_select_t                           sort_core_select,
  input logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] sort_core_node_x,
  input logic [LIST_MAX-1:0][PE_PER_PATH-1:0] psum_llrpe_beta,
  input logic [PSUM_TOP-1:2]                  psum_q [LIST_MAX],
  input logic [LIST_W-1:0]                    qptr_q [LIST_MAX][1:CODE_LOG_MAX],
  input logic                                 leaf_q,
  input logic                                 combine_q,
  input logic                                 fill_q,
  input logic                                 node_q,
  input logic                                 zero_q,
  input logic                                 select_q,
  input logic                                 right_q,
  input logic [CODE_LOG_MAX-1:0]              stage_hot_q,
  input logic [CODE_LOG_MAX-1:0]              target_hot_q,
  input logic [LIST_MAX-1:0][LIST_MAX-1:0]    read_hot_q,
  input logic [LIST_MAX-1:0][LIST_MAX-1:0]    other_hot_q,
  input logic                                 wr_en,
  input logic                                 core_gate_en,
  input logic [LIST_MAX-1:0]                  core_path_gate_en,
  input logic [LIST_MAX-1:0]                  core_path_used,
  input logic                                 step_en,
  input logic                                 ptr_copy,
  input logic [LIST_MAX-1:0]                  slot_wr_en,
  input logic [LIST_MAX-1:0]                  slot_ptr_copy,
  input logic [LIST_MAX-1:0][CODE_LOG_MAX-1:0] stage_wr_en
);

  tk_op_t op;
  logic armed_q = 1'b0;
  logic write_q;
  logic [CODE_LOG_MAX-1:0] target_q;
  logic op_leaf;
  logic op_select;
  logic op_fast;
  logic select_valid;
  logic [CODE_LOG_MAX-1:0] stage_hot;
  logic [CODE_LOG_MAX-1:0] target_hot;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] read_hot;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] other_hot;

  logic unused_op;

  // Arm the checks after reset. The flag keeps rst_n off the synchronous side.
  // The flag starts at 0, because a run from a random state whose reset input is already
  // low gives no falling edge, and its flip-flops take their reset values only at the
  // first clock edge.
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

  assign unused_op = ^{op.chunk, op.step, op.info, op.crc, sort_core_select.live,
                       sort_core_select.erase};
  assign select_valid = sort_core_select.valid;
  assign op_leaf = op.valid && op.last && (op.op inside {OP_LEAF_FROZEN, OP_LEAF_INFO});
  assign op_select = op.valid && (op.phase == PH_SEL);
  assign op_fast = op.valid && (op.op inside {OP_RATE0, OP_REP, OP_RATE1, OP_SPC});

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

  // Check that an idle walk drives an all-zero operation, which the decode enable relies on
  a_idle_op_zero: assert property (@(posedge clk) disable iff (!armed_q)
    !walk_psum_op_s0.valid |-> (walk_psum_op_s0 == '0));

  // Check that every enable on the core clock has the core gate open
  a_core_gate: assert property (@(posedge clk) disable iff (!armed_q)
    (flush || core_psum_start || step_en || ptr_copy) |-> core_gate_en);

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_gate
    // Check the path clock and the stage gates of every slot
    a_path_gate: assert property (@(posedge clk) disable iff (!armed_q)
      (flush || core_psum_start || slot_wr_en[l] || slot_ptr_copy[l]) |-> core_path_gate_en[l]);

    a_stage_gate: assert property (@(posedge clk) disable iff (!armed_q)
      (|stage_wr_en[l]) |-> (slot_wr_en[l] && core_path_gate_en[l]));

    // Check that a slot outside the job is written only by the start and the flush
    a_unused_quiet: assert property (@(posedge clk) disable iff (!armed_q)
      !core_path_used[l] |-> !slot_wr_en[l] && !slot_ptr_copy[l]);

    // Check that a halted core writes no path
    a_halt_quiet: assert property (@(posedge clk) disable iff (!armed_q)
      crc_psum_halt |-> !slot_wr_en[l] && !slot_ptr_copy[l]);
  end

  // Check the registered decode
  a_decode_leaf: assert property (@(posedge clk) disable iff (!armed_q)
    leaf_q == op_leaf);

  a_decode_combine: assert property (@(posedge clk) disable iff (!armed_q)
    combine_q == (op.valid && (op.op == OP_COMBINE)));

  a_decode_fill: assert property (@(posedge clk) disable iff (!armed_q)
    fill_q == (op_select && (op.op inside {OP_LEAF_INFO, OP_REP})));

  a_decode_node: assert property (@(posedge clk) disable iff (!armed_q)
    (node_q == (op_fast && (op.phase == PH_COMMIT) && (op.op inside {OP_RATE1, OP_SPC})))
    && (zero_q == (op_fast && (op.phase == PH_COMMIT) && (op.op == OP_RATE0))));

  a_decode_select: assert property (@(posedge clk) disable iff (!armed_q)
    select_q == op_select);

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

  // Check that a fast node writes once, in the chunk of its phase
  a_fast_write: assert property (@(posedge clk) disable iff (!armed_q)
    (op_fast && wr_en) |-> ((op.op == OP_REP) ? (op.phase == PH_SEL) : (op.phase == PH_COMMIT)));

  // Check the selection timing and the G read
  a_select_slot: assert property (@(posedge clk) disable iff (!armed_q)
    select_valid |-> op_select);

  a_select_given: assert property (@(posedge clk) disable iff (!armed_q)
    (op_select && !crc_psum_halt) |-> select_valid);

  // A slot outside the job reads a copy that it never wrote, so only the job's slots are known
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_beta
    a_beta_known: assert property (@(posedge clk) disable iff (!armed_q)
      (op.valid && (op.op == OP_G) && !crc_psum_halt && core_path_used[l])
      |-> !$isunknown(psum_llrpe_beta[l]));
  end

`ifndef FORMAL
  // Follow every slot's decided leaves as the selections move them, and stop at a halt
  logic [CODE_MAX-1:0] decided_q [LIST_MAX];
  logic halted_q;

  function automatic logic [CODE_MAX-1:0] polar_encode(input logic [CODE_MAX-1:0] bits,
                                                       input int size);
    logic [CODE_MAX-1:0] result;
    result = bits;
    for (int half = 1; half < size; half = half * 2) begin
      for (int i = 0; i < size; i++) begin
        if ((i & half) == 0) result[i] = result[i] ^ result[i+half];
      end
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b1;
    end else if (flush) begin
      halted_q <= 1'b1;
    end else if (core_psum_start) begin
      halted_q <= 1'b0;
    end else if (crc_psum_halt) begin
      halted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (core_psum_start) begin
      for (int l = 0; l < LIST_MAX; l++) decided_q[l] <= '0;
    end else if (select_valid) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        decided_q[l] <= decided_q[sort_core_select.parent[l]];
        if (op.op == OP_LEAF_INFO) begin
          decided_q[l][op.leaf] <= sort_core_select.bit_value[l];
        end else if (op.op == OP_REP) begin
          decided_q[l][int'(op.leaf) + (1 << op.stage) - 1] <= sort_core_select.bit_value[l];
        end
      end
    end else if (op_fast && (op.op inside {OP_RATE1, OP_SPC}) && (op.phase == PH_COMMIT)
                 && !crc_psum_halt) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        automatic logic [CODE_MAX-1:0] codeword = '0;
        automatic logic [CODE_MAX-1:0] leaves;
        codeword[FAST_SIZE_MAX-1:0] = sort_core_node_x[l];
        leaves = polar_encode(codeword, 1 << op.stage);
        for (int k = 0; k < (1 << op.stage); k++) decided_q[l][int'(op.leaf) + k] <= leaves[k];
      end
    end
  end

  // Re-encode the decided leaves left of every node as it starts, and compare with the partial
  // sums seen through each slot's pointers
  always_ff @(posedge clk) begin
    if (armed_q && !flush && !halted_q && !crc_psum_halt && op.valid && op.first
        && (op_fast || (op.op inside {OP_LEAF_FROZEN, OP_LEAF_INFO}))) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        if (core_path_used[l]) begin
          for (int t = int'(op.stage) + 1; t <= CODE_LOG_MAX; t++) begin
            if (op.leaf[t-1]) begin
              automatic int size = 1 << (t - 1);
              automatic int base = int'(op.leaf) & ~((1 << t) - 1);
              automatic logic [CODE_MAX-1:0] expected = polar_encode(decided_q[l] >> base, size);
              for (int k = 0; k < size; k++) begin
                a_psum_reencode: assert (psum_q[qptr_q[l][t]][(1 << t) + k] == expected[k])
                else $error("slot %0d leaf %0d stage %0d bit %0d: partial sum differs from re-encoding",
                            l, op.leaf, t, k);
              end
            end
          end
        end
      end
    end
  end
`endif

endmodule : tk_psum_check

bind tk_psum tk_psum_check u_psum_check (
  .clk(clk),
  .rst_n(rst_n),
  .flush(flush),
  .core_psum_start(core_psum_start),
  .walk_psum_op_s0(walk_psum_op_s0),
  .crc_psum_halt(crc_psum_halt),
  .sort_core_select(sort_core_select),
  .sort_core_node_x(sort_core_node_x),
  .psum_llrpe_beta(psum_llrpe_beta),
  .psum_q(psum_q),
  .qptr_q(qptr_q),
  .leaf_q(leaf_q),
  .combine_q(combine_q),
  .fill_q(fill_q),
  .node_q(node_q),
  .zero_q(zero_q),
  .select_q(select_q),
  .right_q(right_q),
  .stage_hot_q(stage_hot_q),
  .target_hot_q(target_hot_q),
  .read_hot_q(read_hot_q),
  .other_hot_q(other_hot_q),
  .wr_en(wr_en),
  .core_gate_en(core_gate_en),
  .core_path_gate_en(core_path_gate_en),
  .core_path_used(core_path_used),
  .step_en(step_en),
  .ptr_copy(ptr_copy),
  .slot_wr_en(slot_wr_en),
  .slot_ptr_copy(slot_ptr_copy),
  .stage_wr_en(stage_wr_en)
);
