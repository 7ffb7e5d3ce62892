// Path partial-sum memories

module tk_psum
  import tk_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   clk_core,
  input  logic [LIST_MAX-1:0]                    clk_path,
  input  logic                                   core_gate_en,
  input  logic [LIST_MAX-1:0]                    core_path_gate_en,
  input  logic [LIST_MAX-1:0]                    core_path_used,
  input  logic                                   core_gate_test,
  input  logic                                   rst_n,
  input  logic                                   flush,
  input  logic                                   core_psum_start,
  input  tk_op_t                                 walk_psum_op_s0,
  input  logic [CODE_LOG_MAX:0]                  walk_psum_step_hot_s0,
  input  logic                                   crc_psum_halt,
  input  tk_select_t                             sort_core_select,
  input  logic [LIST_MAX-1:0][LIST_MAX-1:0]      sort_core_parent_hot,
  input  logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] sort_core_node_x,
  output logic [LIST_MAX-1:0][PE_PER_PATH-1:0]   psum_llrpe_beta
);

  localparam int STAGES = CODE_LOG_MAX;
  localparam int PE = PE_PER_PATH;
  localparam int HALF = CODE_MAX / 2;
  localparam int CHUNKS_MAX = (HALF > PE) ? HALF / PE : 1;
  localparam int NODE = FAST_SIZE_MAX;
  // A build with a short code keeps halves narrower than a node's codeword.
  localparam int NODE_HALF = (HALF < NODE) ? HALF : NODE;
  // The upper half of the top stage is never read, so it is not stored.
  localparam int PSUM_TOP = CODE_MAX + HALF;

  typedef logic [LIST_W-1:0] slot_t;
  typedef logic [HALF-1:0] row_t;

  // Partial sums, B[t] of copy c at bits 2^t + k
  logic [PSUM_TOP-1:2] psum_q [LIST_MAX];
  slot_t qptr_q [LIST_MAX][1:STAGES];

  // Operation decode of the next cycle
  logic leaf_d;
  logic select_d;
  logic [STAGES-1:0] stage_hot_d;
  logic [STAGES-1:0] target_hot_d;
  logic [STAGES:0] next_hot;
  logic [CHUNKS_MAX-1:0] chunk_hot_d;
  logic unused_inputs;

  // Registered operation decode
  logic leaf_q;
  logic combine_q;
  logic fill_q;
  logic node_q;
  logic zero_q;
  logic select_q;
  logic right_q;
  logic [STAGES-1:0] stage_hot_q;
  logic [STAGES-1:0] target_hot_q;
  logic [CHUNKS_MAX-1:0] chunk_hot_q;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] read_hot_q;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] other_hot_q;
  logic op_valid_q;
  logic step_en;
  logic wr_en;
  logic ptr_copy;
  logic select_write;
  logic read_written;
  logic other_written;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] read_plain_hot;
  logic [LIST_MAX-1:0] slot_wr_en;
  logic [LIST_MAX-1:0] slot_ptr_copy;
  logic [LIST_MAX-1:0][STAGES-1:0] stage_wr_en;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] other_plain_hot;

  // Rows of every copy
  row_t node_row [LIST_MAX];
  row_t other_row [LIST_MAX];
  row_t other_view [LIST_MAX];
  logic [PE-1:0] beta_row [LIST_MAX];

  // Decode the next operation
  assign leaf_d = walk_psum_op_s0.valid && walk_psum_op_s0.last
                  && (walk_psum_op_s0.op inside {OP_LEAF_FROZEN, OP_LEAF_INFO});
  assign select_d = walk_psum_op_s0.valid && (walk_psum_op_s0.phase == PH_SEL);
  assign unused_inputs = ^{walk_psum_op_s0.first, walk_psum_op_s0.leaf, walk_psum_op_s0.info,
                           walk_psum_op_s0.step, walk_psum_op_s0.crc,
                           sort_core_select.valid, sort_core_select.live,
                           sort_core_select.parent, sort_core_select.erase, clk, core_gate_en,
                           core_path_gate_en};

  always_comb begin
    for (int t = 1; t <= STAGES; t++) begin
      stage_hot_d[t-1] = (walk_psum_op_s0.stage == 4'(t));
      target_hot_d[t-1] = leaf_d ? (t == 1) : (walk_psum_op_s0.stage == 4'(t - 1));
    end
    for (int c = 0; c < CHUNKS_MAX; c++) chunk_hot_d[c] = (walk_psum_op_s0.chunk == CHUNK_W'(c));
  end

  // Load the decode while an operation is in flight or just left. An idle walk drives an all-zero
  // operation, so the decode held after that equals the one it would load.
  assign step_en = walk_psum_op_s0.valid || op_valid_q;

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      leaf_q <= 1'b0;
      combine_q <= 1'b0;
      fill_q <= 1'b0;
      node_q <= 1'b0;
      zero_q <= 1'b0;
      select_q <= 1'b0;
      right_q <= 1'b0;
      stage_hot_q <= '0;
      target_hot_q <= '0;
      chunk_hot_q <= '0;
    end else if (flush) begin
      op_valid_q <= 1'b0;
      leaf_q <= 1'b0;
      combine_q <= 1'b0;
      fill_q <= 1'b0;
      node_q <= 1'b0;
      zero_q <= 1'b0;
      select_q <= 1'b0;
      right_q <= 1'b0;
      stage_hot_q <= '0;
      target_hot_q <= '0;
      chunk_hot_q <= '0;
    end else if (step_en) begin
      op_valid_q <= walk_psum_op_s0.valid;
      leaf_q <= leaf_d;
      combine_q <= walk_psum_op_s0.valid && (walk_psum_op_s0.op == OP_COMBINE);
      fill_q <= select_d && (walk_psum_op_s0.op inside {OP_LEAF_INFO, OP_REP});
      node_q <= walk_psum_op_s0.valid && (walk_psum_op_s0.phase == PH_COMMIT)
                && (walk_psum_op_s0.op inside {OP_RATE1, OP_SPC});
      zero_q <= walk_psum_op_s0.valid && (walk_psum_op_s0.phase == PH_COMMIT)
                && (walk_psum_op_s0.op == OP_RATE0);
      select_q <= select_d;
      right_q <= walk_psum_op_s0.right;
      stage_hot_q <= stage_hot_d;
      target_hot_q <= target_hot_d;
      chunk_hot_q <= chunk_hot_d;
    end
  end

  // A leaf or REP fills its half with its decision and keeps the other half of its parent
  assign wr_en = (leaf_q || combine_q || fill_q || node_q || zero_q) && !crc_psum_halt;
  assign ptr_copy = select_q && !crc_psum_halt;
  assign select_write = wr_en && select_q;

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

  // Decode the next stage of a running walk, and whether this edge writes what it reads
  always_comb begin
    read_written = 1'b0;
    other_written = 1'b0;
    next_hot = walk_psum_step_hot_s0;
    for (int t = 1; t <= STAGES; t++) begin
      read_written |= wr_en && target_hot_q[t-1] && next_hot[t];
      other_written |= wr_en && target_hot_q[t-1] && next_hot[t-1];
    end
  end

  // Find the half that a write keeps, as seen through every slot's pointer
  always_comb begin
    for (int p = 0; p < LIST_MAX; p++) begin
      other_view[p] = '0;
      for (int c = 0; c < LIST_MAX; c++) begin
        if (other_hot_q[p][c]) other_view[p] |= other_row[c];
      end
    end
  end

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_path
    slot_t ptr_q [1:STAGES];
    slot_t parent_qptr [1:STAGES];
    slot_t read_ptr;
    slot_t other_ptr;
    slot_t read_plain;
    slot_t other_plain;
    logic [LIST_MAX-1:0] read_parent_hot;
    logic [LIST_MAX-1:0] other_parent_hot;
    slot_t after_ptr [1:STAGES];
    logic  fill_bit;
    row_t  write_row;
    row_t  kept_row;
    row_t  new_row;
    logic [NODE_HALF-1:0] parent_view;

    // Pick the copies for the next operation from the pointers after this edge. A stage written
    // now and a restart name the own copy. A selected slot otherwise reads what its parent
    // would read without the write. The start handshake and the selection only choose between
    // finished lookups, which keeps them off the stage decode.
    always_comb begin
      read_ptr = (|next_hot[STAGES:1]) ? '0 : slot_t'(l);
      other_ptr = (|next_hot[STAGES-1:0]) ? '0 : slot_t'(l);
      read_plain = read_ptr;
      other_plain = other_ptr;
      for (int t = 1; t <= STAGES; t++) begin
        after_ptr[t] = (wr_en && target_hot_q[t-1]) ? slot_t'(l) : qptr_q[l][t];
        if (next_hot[t]) begin
          read_ptr |= after_ptr[t];
          read_plain |= qptr_q[l][t];
        end
        if (next_hot[t-1]) begin
          other_ptr |= after_ptr[t];
          other_plain |= qptr_q[l][t];
        end
      end
      read_plain_hot[l] = LIST_MAX'(1) << read_plain;
      other_plain_hot[l] = LIST_MAX'(1) << other_plain;
    end

    always_comb begin
      read_parent_hot = '0;
      other_parent_hot = '0;
      for (int p = 0; p < LIST_MAX; p++) begin
        if (sort_core_parent_hot[l][p]) begin
          read_parent_hot |= read_plain_hot[p];
          other_parent_hot |= other_plain_hot[p];
        end
      end
    end

    always_ff @(posedge clk_core or negedge rst_n) begin
      if (!rst_n) begin
        read_hot_q[l] <= LIST_MAX'(1) << l;
        other_hot_q[l] <= LIST_MAX'(1) << l;
      end else if (flush || core_psum_start) begin
        read_hot_q[l] <= LIST_MAX'(1) << l;
        other_hot_q[l] <= LIST_MAX'(1) << l;
      end else if (ptr_copy) begin
        read_hot_q[l] <= read_written ? LIST_MAX'(1) << l : read_parent_hot;
        other_hot_q[l] <= other_written ? LIST_MAX'(1) << l : other_parent_hot;
      end else if (step_en) begin
        read_hot_q[l] <= LIST_MAX'(1) << read_ptr;
        other_hot_q[l] <= LIST_MAX'(1) << other_ptr;
      end
    end

    // Read the combined row and the G operands through the own pointer
    always_comb begin
      new_row = '0;
      psum_llrpe_beta[l] = '0;
      for (int p = 0; p < LIST_MAX; p++) begin
        if (read_hot_q[l][p]) begin
          new_row |= node_row[p];
          psum_llrpe_beta[l] |= beta_row[p];
        end
      end
    end

    // Form the written half: the combined row, the decision repeated, the node's codeword or zeros
    assign fill_bit = fill_q && sort_core_select.bit_value[l];

    always_comb begin
      if (combine_q) begin
        write_row = new_row;
      end else begin
        write_row = {HALF{fill_bit}};
        if (node_q) write_row[NODE_HALF-1:0] = sort_core_node_x[l][NODE_HALF-1:0];
      end
    end

    // Keep the other half through the own pointer, or through the parent's at a selection
    always_comb begin
      parent_view = '0;
      for (int p = 0; p < LIST_MAX; p++) begin
        if (sort_core_parent_hot[l][p]) parent_view |= other_view[p][NODE_HALF-1:0];
      end
      kept_row = other_view[l];
      if (select_write) kept_row[NODE_HALF-1:0] = parent_view;
    end

    if (NODE_HALF < NODE) begin : g_short
      logic unused_node;

      assign unused_node = ^sort_core_node_x[l][NODE-1:NODE_HALF];
    end

    // Enable the writes of a slot that the job uses
    assign slot_wr_en[l] = wr_en && core_path_used[l];
    assign slot_ptr_copy[l] = ptr_copy && core_path_used[l];

    // Write half right of the target stage of the own copy. A stage of at least GATE_GROUP_MIN
    // bits has its own gate, the smaller ones stay on the path clock.
    for (genvar t = 1; t <= STAGES; t++) begin : g_stage
      localparam int HALF_T = 1 << (t - 1);
      localparam int BITS_T = (t < STAGES) ? 2 * HALF_T : HALF_T;

      logic clk_stage;
      logic [BITS_T-1:0] sum_q;

      assign stage_wr_en[l][t-1] = slot_wr_en[l] && target_hot_q[t-1];

      if (BITS_T >= GATE_GROUP_MIN) begin : g_gate
        tk_clock_gate u_gate_psum_stage (
            .clk        (clk_path[l]),
            .enable     (stage_wr_en[l][t-1]),
            .test_enable(core_gate_test),
            .clk_gated  (clk_stage)
        );
      end else begin : g_path_clock
        assign clk_stage = clk_path[l];
      end

      for (genvar k = 0; k < BITS_T; k++) begin : g_bit
        localparam bit UPPER = (k >= HALF_T);
        localparam int INDEX = k % HALF_T;

        always_ff @(posedge clk_stage) begin
          if (stage_wr_en[l][t-1]) begin
            sum_q[k] <= (right_q == UPPER) ? write_row[INDEX] : kept_row[INDEX];
          end
        end
      end

      assign psum_q[l][(1 << t)+:BITS_T] = sum_q;
    end

    // Update pointers. A selection copies every pointer of the parent, and a write then names
    // the own copy.
    always_comb begin
      for (int t = 1; t <= STAGES; t++) begin
        parent_qptr[t] = '0;
        for (int p = 0; p < LIST_MAX; p++) begin
          if (sort_core_parent_hot[l][p]) parent_qptr[t] |= qptr_q[p][t];
        end
      end
    end

    // Point every slot at its own copy at the start, so a slot that the job does not use keeps
    // no pointer of an earlier job
    always_ff @(posedge clk_path[l] or negedge rst_n) begin
      if (!rst_n) begin
        for (int t = 1; t <= STAGES; t++) ptr_q[t] <= slot_t'(l);
      end else if (flush || core_psum_start) begin
        for (int t = 1; t <= STAGES; t++) ptr_q[t] <= slot_t'(l);
      end else begin
        for (int t = 1; t <= STAGES; t++) begin
          if (stage_wr_en[l][t-1]) begin
            ptr_q[t] <= slot_t'(l);
          end else if (slot_ptr_copy[l]) begin
            ptr_q[t] <= parent_qptr[t];
          end
        end
      end
    end

    assign qptr_q[l] = ptr_q;
  end

endmodule : tk_psum
