// Path partial-sum memories

module tk_psum
  import tk_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic                                   flush,
  input  logic                                   core_psum_start,
  input  tk_op_t                                 walk_psum_op_s0,
  input  tk_op_t                                 walk_psum_step_s0,
  input  logic                                   crc_psum_halt,
  input  tk_select_t                             sort_core_select,
  input  logic [LIST_MAX-1:0][LIST_MAX-1:0]      sort_core_parent_hot,
  output logic [LIST_MAX-1:0][PE_PER_PATH-1:0]   psum_llrpe_beta
);

  localparam int STAGES = CODE_LOG_MAX;
  localparam int PE = PE_PER_PATH;
  localparam int HALF = CODE_MAX / 2;
  localparam int CHUNKS_MAX = (HALF > PE) ? HALF / PE : 1;
  // The upper half of the top stage is never read, so it is not stored.
  localparam int PSUM_TOP = CODE_MAX + HALF;

  typedef logic [LIST_W-1:0] slot_t;
  typedef logic [HALF-1:0] row_t;

  // Partial sums, B[t] of copy c at bits 2^t + k
  logic [PSUM_TOP-1:2] psum_q [LIST_MAX];
  slot_t qptr_q [LIST_MAX][1:STAGES];

  // Operation decode of the next cycle
  logic leaf_d;
  logic [STAGES-1:0] stage_hot_d;
  logic [STAGES-1:0] target_hot_d;
  logic [STAGES:0] next_hot;
  logic [CHUNKS_MAX-1:0] chunk_hot_d;
  logic unused_inputs;

  // Registered operation decode
  logic leaf_q;
  logic info_q;
  logic combine_q;
  logic right_q;
  logic [STAGES-1:0] stage_hot_q;
  logic [STAGES-1:0] target_hot_q;
  logic [CHUNKS_MAX-1:0] chunk_hot_q;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] read_hot_q;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] other_hot_q;
  logic wr_en;
  logic leaf_copy;
  logic [LIST_MAX-1:0] leaf_other;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] stage_two_hot;

  // Rows of every copy
  row_t node_row [LIST_MAX];
  row_t other_row [LIST_MAX];
  logic [PE-1:0] beta_row [LIST_MAX];

  // Decode the next operation
  assign leaf_d = walk_psum_op_s0.valid && walk_psum_op_s0.last
                  && (walk_psum_op_s0.op inside {OP_LEAF_FROZEN, OP_LEAF_INFO});
  assign unused_inputs = ^{walk_psum_op_s0.first, walk_psum_op_s0.leaf, walk_psum_op_s0.info,
                           walk_psum_step_s0.valid, walk_psum_step_s0.op, walk_psum_step_s0.chunk,
                           walk_psum_step_s0.first, walk_psum_step_s0.last,
                           walk_psum_step_s0.right, walk_psum_step_s0.leaf,
                           walk_psum_step_s0.info, sort_core_select.valid, sort_core_select.live,
                           sort_core_select.parent};

  always_comb begin
    for (int t = 1; t <= STAGES; t++) begin
      stage_hot_d[t-1] = (walk_psum_op_s0.stage == 4'(t));
      target_hot_d[t-1] = leaf_d ? (t == 1) : (walk_psum_op_s0.stage == 4'(t - 1));
    end
    for (int c = 0; c < CHUNKS_MAX; c++) chunk_hot_d[c] = (walk_psum_op_s0.chunk == 3'(c));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_q <= 1'b0;
      info_q <= 1'b0;
      combine_q <= 1'b0;
      right_q <= 1'b0;
      stage_hot_q <= '0;
      target_hot_q <= '0;
      chunk_hot_q <= '0;
    end else if (flush) begin
      leaf_q <= 1'b0;
      info_q <= 1'b0;
      combine_q <= 1'b0;
      right_q <= 1'b0;
      stage_hot_q <= '0;
      target_hot_q <= '0;
      chunk_hot_q <= '0;
    end else begin
      leaf_q <= leaf_d;
      info_q <= (walk_psum_op_s0.op == OP_LEAF_INFO);
      combine_q <= walk_psum_op_s0.valid && (walk_psum_op_s0.op == OP_COMBINE);
      right_q <= walk_psum_op_s0.right;
      stage_hot_q <= stage_hot_d;
      target_hot_q <= target_hot_d;
      chunk_hot_q <= chunk_hot_d;
    end
  end

  assign wr_en = (leaf_q || combine_q) && !crc_psum_halt;
  assign leaf_copy = wr_en && leaf_q && info_q;

  // Read rows of every copy
  always_comb begin
    for (int p = 0; p < LIST_MAX; p++) begin
      node_row[p] = '0;
      other_row[p] = '0;
      beta_row[p] = '0;

      // Combine B[s] into [low ^ high, high]
      for (int s = 1; s < STAGES; s++) begin
        for (int k = 0; k < (1 << (s - 1)); k++) begin
          if (stage_hot_q[s-1]) begin
            node_row[p][k] |= psum_q[p][(1 << s) + k] ^ psum_q[p][(1 << s) + (1 << (s - 1)) + k];
            node_row[p][(1 << (s - 1)) + k] |= psum_q[p][(1 << s) + (1 << (s - 1)) + k];
          end
        end
      end

      // Half of B[t] that the write keeps
      for (int t = 1; t <= STAGES; t++) begin
        for (int k = 0; k < (1 << (t - 1)); k++) begin
          if (target_hot_q[t-1]) begin
            if (right_q) begin
              other_row[p][k] |= psum_q[p][(1 << t) + k];
            end else if (t < STAGES) begin
              other_row[p][k] |= psum_q[p][(1 << t) + (1 << (t - 1)) + k];
            end
          end
        end
      end

      // Lower half of B[s] for G
      for (int s = 1; s <= STAGES; s++) begin
        for (int c = 0; c < CHUNKS_MAX; c++) begin
          for (int j = 0; j < PE; j++) begin
            if (PE * c + j < (1 << (s - 1))) begin
              if (stage_hot_q[s-1] && chunk_hot_q[c]) beta_row[p][j] |= psum_q[p][(1 << s) + PE * c + j];
            end
          end
        end
      end
    end
  end

  // Decode the next stage of a running walk, and the B[2] copy of every copy
  always_comb begin
    for (int t = 0; t <= STAGES; t++) next_hot[t] = (walk_psum_step_s0.stage == 4'(t));
    for (int p = 0; p < LIST_MAX; p++) stage_two_hot[p] = LIST_MAX'(1) << qptr_q[p][2];
  end

  // Find the half of B[1] that a leaf keeps, as seen through every slot's pointer
  always_comb begin
    for (int p = 0; p < LIST_MAX; p++) begin
      leaf_other[p] = 1'b0;
      for (int c = 0; c < LIST_MAX; c++) begin
        if (other_hot_q[p][c]) leaf_other[p] |= other_row[c][0];
      end
    end
  end

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_path
    slot_t parent_qptr [1:STAGES];
    slot_t read_ptr;
    slot_t other_ptr;
    logic [LIST_MAX-1:0] parent_hot;
    slot_t after_ptr [1:STAGES];
    logic  leaf_bit;
    logic  leaf_kept;
    row_t  new_row;
    row_t  other;

    // Pick the copies for the next operation from the pointers after this edge. A stage written
    // now and a restart name the own copy. The operation after a leaf selection is at stage 1,
    // so it reads the B[1] that the leaf writes and targets B[2] of the parent's copy. The start
    // handshake and the selection only choose between finished lookups, which keeps them off
    // the stage decode.
    always_comb begin
      read_ptr = (|next_hot[STAGES:1]) ? '0 : slot_t'(l);
      other_ptr = (|next_hot[STAGES-1:0]) ? '0 : slot_t'(l);
      parent_hot = '0;
      for (int t = 1; t <= STAGES; t++) begin
        after_ptr[t] = (wr_en && target_hot_q[t-1]) ? slot_t'(l) : qptr_q[l][t];
        if (next_hot[t]) read_ptr |= after_ptr[t];
        if (next_hot[t-1]) other_ptr |= after_ptr[t];
      end
      for (int p = 0; p < LIST_MAX; p++) begin
        if (sort_core_parent_hot[l][p]) parent_hot |= stage_two_hot[p];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_hot_q[l] <= LIST_MAX'(1) << l;
        other_hot_q[l] <= LIST_MAX'(1) << l;
      end else begin
        if (flush) begin
          read_hot_q[l] <= LIST_MAX'(1) << l;
          other_hot_q[l] <= LIST_MAX'(1) << l;
        end else begin
          if (core_psum_start || leaf_copy) begin
            read_hot_q[l] <= LIST_MAX'(1) << l;
          end else begin
            read_hot_q[l] <= LIST_MAX'(1) << read_ptr;
          end
          if (leaf_copy) begin
            other_hot_q[l] <= parent_hot;
          end else if (core_psum_start) begin
            other_hot_q[l] <= LIST_MAX'(1) << l;
          end else begin
            other_hot_q[l] <= LIST_MAX'(1) << other_ptr;
          end
        end
      end
    end

    // Only a leaf writes B[1], and it keeps the other half from the parent's copy
    assign leaf_bit = info_q && sort_core_select.bit_value[l];
    assign leaf_kept = info_q ? |(sort_core_parent_hot[l] & leaf_other) : leaf_other[l];

    always_comb begin
      new_row = '0;
      other = '0;
      psum_llrpe_beta[l] = '0;
      for (int p = 0; p < LIST_MAX; p++) begin
        if (read_hot_q[l][p]) begin
          new_row |= node_row[p];
          psum_llrpe_beta[l] |= beta_row[p];
        end
        if (other_hot_q[l][p]) other |= other_row[p];
      end
    end

    // Write the leaf bit into B[1] of the own copy
    for (genvar k = 0; k < 2; k++) begin : g_leaf_bit
      localparam bit UPPER = (k == 1);

      always_ff @(posedge clk) begin
        if (wr_en && target_hot_q[0]) begin
          psum_q[l][2 + k] <= (right_q == UPPER) ? leaf_bit : leaf_kept;
        end
      end
    end

    // Write the combined row into the target stage of the own copy
    for (genvar t = 2; t <= STAGES; t++) begin : g_stage
      localparam int HALF_T = 1 << (t - 1);
      localparam int BITS_T = (t < STAGES) ? 2 * HALF_T : HALF_T;

      for (genvar k = 0; k < BITS_T; k++) begin : g_bit
        localparam bit UPPER = (k >= HALF_T);
        localparam int INDEX = k % HALF_T;

        always_ff @(posedge clk) begin
          if (wr_en && target_hot_q[t-1]) begin
            psum_q[l][(1 << t) + k] <= (right_q == UPPER) ? new_row[INDEX] : other[INDEX];
          end
        end
      end
    end

    // Update pointers. A selection copies every pointer of the parent.
    always_comb begin
      for (int t = 1; t <= STAGES; t++) begin
        parent_qptr[t] = '0;
        for (int p = 0; p < LIST_MAX; p++) begin
          if (sort_core_parent_hot[l][p]) parent_qptr[t] |= qptr_q[p][t];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int t = 1; t <= STAGES; t++) qptr_q[l][t] <= slot_t'(l);
      end else if (flush || core_psum_start) begin
        for (int t = 1; t <= STAGES; t++) qptr_q[l][t] <= slot_t'(l);
      end else if (wr_en) begin
        if (leaf_copy) begin
          for (int t = 2; t <= STAGES; t++) qptr_q[l][t] <= parent_qptr[t];
        end
        for (int t = 1; t <= STAGES; t++) begin
          if (target_hot_q[t-1]) qptr_q[l][t] <= slot_t'(l);
        end
      end
    end
  end

endmodule : tk_psum
