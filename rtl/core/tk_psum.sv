// Path partial-sum memories

module tk_psum
  import tk_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic                                   flush,
  input  logic                                   core_psum_start,
  input  tk_op_t                                 walk_psum_op_s1,
  input  logic                                   crc_psum_halt,
  input  tk_select_t                             sort_core_select,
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

  // Operation decode
  logic op_leaf;
  logic op_info;
  logic op_combine;
  logic wr_en;
  logic [STAGES-1:0] stage_hot;
  logic [STAGES-1:0] target_hot;
  logic [CHUNKS_MAX-1:0] chunk_hot;
  logic unused_inputs;

  // Rows of every copy
  row_t node_row [LIST_MAX];
  row_t other_row [LIST_MAX];
  logic [PE-1:0] beta_row [LIST_MAX];

  // Decode the operation
  assign op_leaf = walk_psum_op_s1.valid && walk_psum_op_s1.last
                   && (walk_psum_op_s1.op inside {OP_LEAF_FROZEN, OP_LEAF_INFO});
  assign op_info = (walk_psum_op_s1.op == OP_LEAF_INFO);
  assign op_combine = walk_psum_op_s1.valid && (walk_psum_op_s1.op == OP_COMBINE);
  assign wr_en = (op_leaf || op_combine) && !crc_psum_halt;
  assign unused_inputs = ^{walk_psum_op_s1.first, walk_psum_op_s1.leaf, walk_psum_op_s1.info,
                           sort_core_select.valid, sort_core_select.live};

  always_comb begin
    for (int t = 1; t <= STAGES; t++) begin
      stage_hot[t-1] = (walk_psum_op_s1.stage == 4'(t));
      target_hot[t-1] = op_leaf ? (t == 1) : (walk_psum_op_s1.stage == 4'(t - 1));
    end
    for (int c = 0; c < CHUNKS_MAX; c++) chunk_hot[c] = (walk_psum_op_s1.chunk == 3'(c));
  end

  // Read rows of every copy
  always_comb begin
    for (int p = 0; p < LIST_MAX; p++) begin
      node_row[p] = '0;
      other_row[p] = '0;
      beta_row[p] = '0;

      // Combine B[s] into [low ^ high, high]
      for (int s = 1; s < STAGES; s++) begin
        for (int k = 0; k < (1 << (s - 1)); k++) begin
          if (stage_hot[s-1]) begin
            node_row[p][k] |= psum_q[p][(1 << s) + k] ^ psum_q[p][(1 << s) + (1 << (s - 1)) + k];
            node_row[p][(1 << (s - 1)) + k] |= psum_q[p][(1 << s) + (1 << (s - 1)) + k];
          end
        end
      end

      // Half of B[t] that the write keeps
      for (int t = 1; t <= STAGES; t++) begin
        for (int k = 0; k < (1 << (t - 1)); k++) begin
          if (target_hot[t-1]) begin
            if (walk_psum_op_s1.right) begin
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
              if (stage_hot[s-1] && chunk_hot[c]) beta_row[p][j] |= psum_q[p][(1 << s) + PE * c + j];
            end
          end
        end
      end
    end
  end

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_path
    slot_t read_ptr;
    slot_t other_ptr;
    slot_t leaf_ptr;
    row_t  new_row;
    row_t  other;

    // Pick the copies this path reads
    always_comb begin
      read_ptr = slot_t'(l);
      other_ptr = slot_t'(l);
      for (int t = 1; t <= STAGES; t++) begin
        if (stage_hot[t-1]) read_ptr = qptr_q[l][t];
        if (target_hot[t-1]) other_ptr = qptr_q[l][t];
      end
      leaf_ptr = op_info ? qptr_q[sort_core_select.parent[l]][1] : qptr_q[l][1];
      if (op_leaf) other_ptr = leaf_ptr;
    end

    always_comb begin
      new_row = node_row[read_ptr];
      if (op_leaf) new_row = row_t'(op_info && sort_core_select.bit_value[l]);
      other = other_row[other_ptr];
    end

    assign psum_llrpe_beta[l] = beta_row[read_ptr];

    // Write the target stage of the own copy
    for (genvar t = 1; t <= STAGES; t++) begin : g_stage
      localparam int HALF_T = 1 << (t - 1);
      localparam int BITS_T = (t < STAGES) ? 2 * HALF_T : HALF_T;

      for (genvar k = 0; k < BITS_T; k++) begin : g_bit
        localparam bit UPPER = (k >= HALF_T);
        localparam int INDEX = k % HALF_T;

        always_ff @(posedge clk) begin
          if (wr_en && target_hot[t-1]) begin
            psum_q[l][(1 << t) + k] <= (walk_psum_op_s1.right == UPPER) ? new_row[INDEX] : other[INDEX];
          end
        end
      end
    end

    // Update pointers. A selection copies every pointer of the parent.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int t = 1; t <= STAGES; t++) qptr_q[l][t] <= slot_t'(l);
      end else if (flush || core_psum_start) begin
        for (int t = 1; t <= STAGES; t++) qptr_q[l][t] <= slot_t'(l);
      end else if (wr_en) begin
        if (op_leaf && op_info) begin
          for (int t = 2; t <= STAGES; t++) qptr_q[l][t] <= qptr_q[sort_core_select.parent[l]][t];
        end
        for (int t = 1; t <= STAGES; t++) begin
          if (target_hot[t-1]) qptr_q[l][t] <= slot_t'(l);
        end
      end
    end
  end

endmodule : tk_psum
