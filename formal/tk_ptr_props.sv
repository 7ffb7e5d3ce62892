// Pointer proofs of the path memories

module tk_ptr_props
  import tk_pkg::*;
(
  input logic                          clk,
  input logic                          rst_n,
  input logic                          flush,
  input logic                          start,
  input tk_op_t                        next_op,
  input tk_op_t                        next_step,
  input logic [3:0]                    code_log,
  input logic                          halt,
  input logic                          rrec_core_wr_valid,
  input logic [4:0]                    rrec_core_wr_row,
  input logic [LANES-1:0][LLR_W-1:0]   rrec_core_wr_data,
  input tk_select_t                    select,
  input logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] node_x
);

  localparam int STAGES = CODE_LOG_MAX;
  localparam int PE = PE_PER_PATH;
  localparam int HALF = CODE_MAX / 2;
  localparam int PSUM_TOP = CODE_MAX + HALF;

  typedef logic [LIST_W-1:0] slot_t;

  logic [LIST_MAX-1:0][PE-1:0]    beta;
  logic [LIST_MAX-1:0][LLR_W-1:0] alpha;
  tk_op_t op;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] parent_hot;
  logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] node_hard;
  logic [LIST_MAX-1:0][PM_W-1:0] node_pen0;
  logic [LIST_MAX-1:0][PM_W-1:0] node_pen1;
  logic [LIST_MAX-1:0][FAST_REL_W-1:0] rel_mag;
  logic [LIST_MAX-1:0][FAST_REL_W-1:0] rel0_mag;
  logic [LIST_MAX-1:0][FAST_POS_W-1:0] rel_pos;
  logic [LIST_MAX-1:0][FAST_POS_W-1:0] rel0_pos;
  logic [STAGES:0] step_hot;

  // Give the stage of the stepped operation one-hot, as the walk does
  assign step_hot = (STAGES + 1)'(1) << next_step.stage;

  // Give the parents also one-hot, as the sorter does
  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) parent_hot[l] = LIST_MAX'(1) << select.parent[l];
  end

  // Register the operation as the walk does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) op <= '0;
    else if (flush) op <= '0;
    else op <= next_op;
  end

  tk_llrpe u_llrpe (
    .clk(clk),
    .clk_core(clk),
    .clk_path({LIST_MAX{clk}}),
    .rst_n(rst_n),
    .core_gate_en(1'b1),
    .core_path_gate_en('1),
    .core_path_used('1),
    .core_gate_test(1'b1),
    .flush(flush),
    .core_llrpe_start(start),
    .walk_llrpe_op_s0(next_op),
    .walk_llrpe_step_op_s0(next_step),
    .walk_llrpe_start_op_s0(next_op),
    .walk_llrpe_step_hot_s0(step_hot),
    .walk_llrpe_code_log(code_log),
    .crc_llrpe_halt(halt),
    .rrec_core_wr_valid(rrec_core_wr_valid),
    .rrec_core_wr_row(rrec_core_wr_row),
    .rrec_core_wr_data(rrec_core_wr_data),
    .sort_core_select(select),
    .sort_core_parent_hot(parent_hot),
    .psum_llrpe_beta(beta),
    .llrpe_sort_alpha(alpha),
    .llrpe_core_node_hard(node_hard),
    .llrpe_sort_node_pen0(node_pen0),
    .llrpe_sort_node_pen1(node_pen1),
    .llrpe_sort_rel_mag(rel_mag),
    .llrpe_sort_rel0_mag(rel0_mag),
    .llrpe_sort_rel_pos(rel_pos),
    .llrpe_sort_rel0_pos(rel0_pos)
  );

  tk_psum u_psum (
    .clk(clk),
    .clk_core(clk),
    .clk_path({LIST_MAX{clk}}),
    .core_gate_en(1'b1),
    .core_path_gate_en('1),
    .core_path_used('1),
    .core_gate_test(1'b1),
    .rst_n(rst_n),
    .flush(flush),
    .core_psum_start(start),
    .walk_psum_op_s0(next_op),
    .walk_psum_step_hot_s0(step_hot),
    .crc_psum_halt(halt),
    .sort_core_select(select),
    .sort_core_parent_hot(parent_hot),
    .sort_core_node_x(node_x),
    .psum_llrpe_beta(beta)
  );

`ifdef FORMAL

  // Pick the memory under proof, both by default
`ifdef TK_PTR_SUM_ONLY
  localparam bit CHECK_LLR = 1'b0;
`else
  localparam bit CHECK_LLR = 1'b1;
`endif
`ifdef TK_PTR_LLR_ONLY
  localparam bit CHECK_SUM = 1'b0;
`else
  localparam bit CHECK_SUM = 1'b1;
`endif

  // Pick the pointer rules or the private views, both by default. The pointer
  // rules alone leave the memory data out of the model.
`ifdef TK_PTR_VIEW_ONLY
  localparam bit CHECK_PTR = 1'b0;
`else
  localparam bit CHECK_PTR = 1'b1;
`endif
`ifdef TK_PTR_PTR_ONLY
  localparam bit CHECK_VIEW = 1'b0;
`else
  localparam bit CHECK_VIEW = 1'b1;
`endif

  // Internal state under proof
  slot_t ptr [LIST_MAX][STAGES];
  slot_t qptr [LIST_MAX][1:STAGES];
  logic [CODE_MAX-1:1][LLR_W-1:0] mem [LIST_MAX];
  logic [PSUM_TOP-1:2] psum [LIST_MAX];
  logic [LIST_MAX-1:0][LLR_W-1:0] pe_out [PE];
  logic [LIST_MAX-1:0][LLR_W-1:0] operand_a [PE];
  logic [LIST_MAX-1:0][LLR_W-1:0] operand_b [PE];
  logic [CODE_MAX-1:0][LLR_W-1:0] channel;

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_operand
    for (genvar j = 0; j < PE; j++) begin : g_pe
      assign operand_a[j][l] = u_llrpe.g_path[l].a[j];
      assign operand_b[j][l] = u_llrpe.g_path[l].b[j];
    end
  end

  // See a row still in the write register as written
  always_comb begin
    channel = u_llrpe.chan_q[u_llrpe.buf_run_q];
    for (int r = 0; r < CODE_MAX / LANES; r++) begin
      if (u_llrpe.chan_row_wr[u_llrpe.buf_run_q][r]) begin
        channel[LANES * r +: LANES] = u_llrpe.chan_wr_data_q;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      for (int s = 0; s < STAGES; s++) ptr[l][s] = u_llrpe.ptr_q[l][s];
      for (int t = 1; t <= STAGES; t++) qptr[l][t] = u_psum.qptr_q[l][t];
      mem[l] = u_llrpe.mem_q[l];
      psum[l] = u_psum.psum_q[l];
      for (int j = 0; j < PE; j++) pe_out[j][l] = u_llrpe.pe_out[l][j];
    end
  end

  // Start from reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Keep both operations in the walk's form. The build has one code length,
  // every F or G at N = 32 is a single chunk, and the registered operation is
  // constrained too so that induction starts from a walk state. A fast node
  // has its phases by chunk and at most one step per slot.
  localparam int STEPS_MAX = LIST_MAX;

  function automatic logic phase_form(input tk_op_t candidate);
    logic ok;
    int after;
    case (candidate.op)
      OP_LEAF_INFO: begin
        ok = candidate.step == '0 && candidate.chunk <= CHUNK_W'(3);
        ok &= candidate.phase == ((candidate.chunk == '0) ? PH_CAND :
                                  (candidate.chunk == CHUNK_W'(1)) ? PH_CMP :
                                  (candidate.chunk == CHUNK_W'(2)) ? PH_RANK : PH_SEL);
        ok &= candidate.last == (candidate.chunk == CHUNK_W'(3));
      end
      OP_RATE0: begin
        ok = candidate.step == '0 && candidate.chunk <= CHUNK_W'(1);
        ok &= candidate.phase == ((candidate.chunk == '0) ? PH_READ : PH_COMMIT);
        ok &= candidate.last == (candidate.chunk == CHUNK_W'(1));
      end
      OP_REP: begin
        ok = candidate.step == '0 && candidate.chunk <= CHUNK_W'(4);
        ok &= candidate.phase == ((candidate.chunk == '0) ? PH_READ :
                                  (candidate.chunk == CHUNK_W'(1)) ? PH_CAND :
                                  (candidate.chunk == CHUNK_W'(2)) ? PH_CMP :
                                  (candidate.chunk == CHUNK_W'(3)) ? PH_RANK : PH_SEL);
        ok &= candidate.last == (candidate.chunk == CHUNK_W'(4));
      end
      OP_RATE1, OP_SPC: begin
        ok = candidate.chunk <= CHUNK_W'(2 + 4 * STEPS_MAX);
        ok &= candidate.last == (candidate.phase == PH_COMMIT);
        if (candidate.chunk == '0) begin
          ok &= candidate.phase == PH_READ && candidate.step == '0;
        end else if (candidate.chunk == CHUNK_W'(1)) begin
          ok &= candidate.phase == PH_WAIT && candidate.step == '0;
        end else begin
          after = int'(candidate.chunk) - 2;
          if (candidate.phase == PH_COMMIT) begin
            ok &= (after % 4) == 0 && int'(candidate.step) == after / 4;
          end else begin
            ok &= int'(candidate.step) == after / 4 && int'(candidate.step) < STEPS_MAX;
            ok &= candidate.phase == (((after % 4) == 0) ? PH_CAND :
                                      ((after % 4) == 1) ? PH_CMP :
                                      ((after % 4) == 2) ? PH_RANK : PH_SEL);
          end
        end
      end
      default: begin
        ok = candidate.phase == PH_PLAIN && candidate.step == '0 && candidate.chunk == '0;
        ok &= candidate.last;
      end
    endcase
    return ok;
  endfunction

  function automatic logic op_form(input tk_op_t candidate, input logic [3:0] length);
    logic ok;
    ok = candidate.op inside {OP_F, OP_G, OP_COMBINE, OP_LEAF_FROZEN, OP_LEAF_INFO, OP_RATE0,
                              OP_REP, OP_RATE1, OP_SPC};
    ok &= candidate.first == (candidate.chunk == '0);
    ok &= phase_form(candidate);
    if (candidate.op inside {OP_F, OP_G}) ok &= candidate.stage >= 4'd1 && candidate.stage <= length;
    if (candidate.op inside {OP_COMBINE, OP_RATE0, OP_REP, OP_RATE1}) begin
      ok &= candidate.stage >= 4'd1 && candidate.stage < length;
    end
    if (candidate.op == OP_SPC) ok &= candidate.stage >= 4'd2 && candidate.stage < length;
    if (candidate.op inside {OP_LEAF_FROZEN, OP_LEAF_INFO}) ok &= candidate.stage == 4'd0;
    return !candidate.valid || ok;
  endfunction

  // Follow the walk's order of operations, with any frozen set
  function automatic logic op_order(input tk_op_t current, input tk_op_t next);
    if (!current.valid) return !next.valid;
    if (!current.last) begin
      return next.valid && next.op == current.op && next.stage == current.stage
             && next.right == current.right && next.chunk == current.chunk + CHUNK_W'(1);
    end
    if (!next.valid) return 1'b1;
    case (current.op)
      OP_F, OP_G: begin
        if (current.stage == 4'd1) return next.op inside {OP_LEAF_FROZEN, OP_LEAF_INFO};
        return next.op inside {OP_F, OP_RATE0, OP_REP, OP_RATE1, OP_SPC}
               && next.stage == current.stage - 4'd1;
      end
      OP_LEAF_FROZEN, OP_LEAF_INFO: return next.op inside {OP_G, OP_COMBINE} && next.stage == 4'd1;
      OP_COMBINE, OP_RATE0, OP_REP, OP_RATE1, OP_SPC: begin
        return next.op inside {OP_G, OP_COMBINE} && next.stage == current.stage + 4'd1;
      end
      default: return 1'b0;
    endcase
  endfunction

  always_comb begin
    assume (code_log == 4'(CODE_LOG_MAX));
    assume (op_form(next_op, code_log));
    assume (op_form(op, code_log));
    // The walk drives an all-zero operation while idle, which the decode enables rely on
    if (!next_op.valid) assume (next_op == '0);
    if (!start) assume (next_step == next_op);
    if (start) begin
      assume (next_op.valid && next_op.op == OP_F && next_op.stage == code_log && next_op.first);
    end else if (!flush) begin
      assume (op_order(op, next_op));
    end
  end

  // Decode the operation as the units do
  logic fg;
  logic leaf;
  logic info_leaf;
  logic combine;
  logic fill;
  logic node_write;
  logic select_now;
  logic psum_write;
  logic clear;
  logic leaf_read;

  assign fg = op.valid && (op.op inside {OP_F, OP_G});
  assign leaf = op.valid && op.last && (op.op inside {OP_LEAF_FROZEN, OP_LEAF_INFO});
  assign info_leaf = leaf && op.op == OP_LEAF_INFO;
  assign combine = op.valid && op.op == OP_COMBINE;
  assign fill = op.valid && op.phase == PH_SEL && (op.op inside {OP_LEAF_INFO, OP_REP});
  assign node_write = op.valid && op.phase == PH_COMMIT && (op.op inside {OP_RATE0, OP_RATE1, OP_SPC});
  assign select_now = op.valid && op.phase == PH_SEL && !halt;
  assign psum_write = (leaf || combine || fill || node_write) && !halt;
  assign clear = flush || start;

  // Record the stage of each write, checked after the update
  logic [STAGES-1:0] llr_written_q;
  logic [STAGES:1] psum_written_q;

  assign leaf_read = op.valid && (op.op inside {OP_LEAF_FROZEN, OP_LEAF_INFO}) && llr_written_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_written_q <= '0;
      psum_written_q <= '0;
    end else begin
      for (int s = 0; s < STAGES; s++) begin
        llr_written_q[s] <= fg && !halt && !clear && op.stage == 4'(s + 1);
      end
      for (int t = 1; t <= STAGES; t++) begin
        psum_written_q[t] <= psum_write && !clear && (leaf ? t == 1 : op.stage == 4'(t - 1));
      end
    end
  end

  // Check that no other slot points at a copy just written
  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        for (int l = 0; l < LIST_MAX; l++) begin
          for (int c = 0; c < LIST_MAX; c++) begin
            if (CHECK_PTR && CHECK_LLR && llr_written_q[s] && l != c) assert (ptr[l][s] != slot_t'(c));
          end
        end
      end
      for (int t = 1; t <= STAGES; t++) begin
        for (int l = 0; l < LIST_MAX; l++) begin
          for (int c = 0; c < LIST_MAX; c++) begin
            if (CHECK_PTR && CHECK_SUM && psum_written_q[t] && l != c) assert (qptr[l][t] != slot_t'(c));
          end
        end
      end
    end
  end

  // Private copy of every path's LLR stages, with a flag per written stage
  logic [CODE_MAX-1:1][LLR_W-1:0] llr_copy_q [LIST_MAX];
  logic [STAGES-1:0] llr_known_q [LIST_MAX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LIST_MAX; l++) llr_known_q[l] <= '0;
    end else if (clear) begin
      for (int l = 0; l < LIST_MAX; l++) llr_known_q[l] <= '0;
    end else if (select_now) begin
      for (int l = 0; l < LIST_MAX; l++) llr_known_q[l] <= llr_known_q[select.parent[l]];
    end else if (fg && !halt) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        for (int s = 0; s < STAGES; s++) begin
          if (op.stage == 4'(s + 1)) llr_known_q[l][s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select_now) begin
      for (int l = 0; l < LIST_MAX; l++) llr_copy_q[l] <= llr_copy_q[select.parent[l]];
    end else if (fg && !halt) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        for (int s = 0; s < STAGES; s++) begin
          for (int i = 0; i < (1 << s); i++) begin
            if (op.stage == 4'(s + 1)) llr_copy_q[l][(1 << s) + i] <= pe_out[i][l];
          end
        end
      end
    end
  end

  // Private copy of every path's partial sums, with a flag per written half
  logic [PSUM_TOP-1:2] sum_copy_q [LIST_MAX];
  logic [STAGES:1] sum_low_known_q [LIST_MAX];
  logic [STAGES:1] sum_high_known_q [LIST_MAX];
  logic [PSUM_TOP-1:2] sum_next [LIST_MAX];
  logic [STAGES:1] low_next [LIST_MAX];
  logic [STAGES:1] high_next [LIST_MAX];

  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      slot_t source;
      logic [HALF-1:0] row;
      logic row_known;

      // Start from the parent's sums at a selection
      source = select_now ? select.parent[l] : slot_t'(l);
      sum_next[l] = sum_copy_q[source];
      low_next[l] = sum_low_known_q[source];
      high_next[l] = sum_high_known_q[source];

      // Form the half that the write replaces
      row = '0;
      row_known = 1'b1;
      if (leaf || fill) begin
        row = {HALF{(info_leaf || (op.op == OP_REP)) && select.bit_value[l]}};
      end else if (node_write) begin
        for (int k = 0; k < HALF; k++) row[k] = (op.op != OP_RATE0) && node_x[l][k];
      end else begin
        for (int s = 1; s < STAGES; s++) begin
          if (op.stage == 4'(s)) begin
            for (int k = 0; k < (1 << (s - 1)); k++) begin
              row[k] = sum_copy_q[l][(1 << s) + k] ^ sum_copy_q[l][(1 << s) + (1 << (s - 1)) + k];
              row[(1 << (s - 1)) + k] = sum_copy_q[l][(1 << s) + (1 << (s - 1)) + k];
            end
            row_known = sum_low_known_q[l][s] && sum_high_known_q[l][s];
          end
        end
      end

      // Write it into half right of the target stage
      for (int t = 1; t <= STAGES; t++) begin
        if (psum_write && (leaf ? t == 1 : op.stage == 4'(t - 1))) begin
          for (int k = 0; k < (1 << (t - 1)); k++) begin
            if (!op.right) sum_next[l][(1 << t) + k] = row[k];
            else if (t < STAGES) sum_next[l][(1 << t) + (1 << (t - 1)) + k] = row[k];
          end
          if (!op.right) low_next[l][t] = row_known;
          else if (t < STAGES) high_next[l][t] = row_known;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        sum_low_known_q[l] <= '0;
        sum_high_known_q[l] <= '0;
      end
    end else if (clear) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        sum_low_known_q[l] <= '0;
        sum_high_known_q[l] <= '0;
      end
    end else if (psum_write || select_now) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        sum_low_known_q[l] <= low_next[l];
        sum_high_known_q[l] <= high_next[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (psum_write || select_now) begin
      for (int l = 0; l < LIST_MAX; l++) sum_copy_q[l] <= sum_next[l];
    end
  end

  // Check that every path reads through its pointers what it wrote itself
  always_comb begin
    if (rst_n) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        for (int s = 0; s < STAGES; s++) begin
          for (int i = 0; i < (1 << s); i++) begin
            if (CHECK_VIEW && CHECK_LLR && llr_known_q[l][s]) assert (mem[ptr[l][s]][(1 << s) + i] == llr_copy_q[l][(1 << s) + i]);
          end
        end
        for (int t = 1; t <= STAGES; t++) begin
          for (int k = 0; k < (1 << (t - 1)); k++) begin
            if (CHECK_VIEW && CHECK_SUM && sum_low_known_q[l][t]) assert (psum[qptr[l][t]][(1 << t) + k] == sum_copy_q[l][(1 << t) + k]);
            if (CHECK_VIEW && CHECK_SUM && t < STAGES && sum_high_known_q[l][t]) begin
              assert (psum[qptr[l][t]][(1 << t) + (1 << (t - 1)) + k]
                      == sum_copy_q[l][(1 << t) + (1 << (t - 1)) + k]);
            end
          end
        end
      end
    end
  end

  // Check the operands and the reads at the unit ports
  always_comb begin
    if (rst_n) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        if (CHECK_VIEW && CHECK_LLR && fg && op.stage == code_log) begin
          for (int j = 0; j < HALF; j++) begin
            assert (operand_a[j][l] == channel[j]);
            assert (operand_b[j][l] == channel[HALF + j]);
          end
        end
        for (int s = 1; s < STAGES; s++) begin
          for (int j = 0; j < (1 << (s - 1)); j++) begin
            if (CHECK_VIEW && CHECK_LLR && fg && op.stage == 4'(s) && llr_known_q[l][s]) begin
              assert (operand_a[j][l] == llr_copy_q[l][(1 << s) + j]);
              assert (operand_b[j][l] == llr_copy_q[l][(1 << s) + (1 << (s - 1)) + j]);
            end
          end
        end
        // A leaf reads its LLR from the own copy in the cycle after the F or G that wrote it
        if (CHECK_VIEW && CHECK_LLR && llr_known_q[l][0] && leaf_read) begin
          assert (alpha[l] == llr_copy_q[l][1]);
        end
        for (int s = 1; s <= STAGES; s++) begin
          for (int j = 0; j < (1 << (s - 1)); j++) begin
            if (CHECK_VIEW && CHECK_SUM && op.valid && op.op == OP_G && op.stage == 4'(s) && sum_low_known_q[l][s]) begin
              assert (beta[l][j] == sum_copy_q[l][(1 << s) + j]);
            end
          end
        end
      end
    end
  end

  // Check the registered decode and read pointers against the operation. These also make the
  // invariants above inductive.
  always_comb begin
    if (rst_n && !init_q) begin
      if (CHECK_PTR && CHECK_LLR) begin
        assert (u_llrpe.fg_q == (op.valid && (op.op inside {OP_F, OP_G})));
        assert (u_llrpe.select_q == (op.valid && op.phase == PH_SEL));
        for (int s = 1; s <= STAGES; s++) assert (u_llrpe.stage_hot_q[s-1] == (op.stage == 4'(s)));
        if (fg) assert (u_llrpe.g_q == (op.op == OP_G));
        for (int l = 0; l < LIST_MAX; l++) begin
          for (int s = 1; s < STAGES; s++) begin
            if (op.valid && op.stage == 4'(s)) assert (u_llrpe.path_hot_q[l] == LIST_MAX'(1) << ptr[l][s]);
          end
        end
      end
      if (CHECK_PTR && CHECK_SUM) begin
        assert (u_psum.leaf_q == leaf);
        assert (u_psum.combine_q == combine);
        assert (u_psum.fill_q == fill);
        assert ((u_psum.node_q || u_psum.zero_q) == node_write);
        assert (u_psum.select_q == (op.valid && op.phase == PH_SEL));
        if (op.valid) assert (u_psum.right_q == op.right);
        for (int t = 1; t <= STAGES; t++) begin
          assert (u_psum.stage_hot_q[t-1] == (op.stage == 4'(t)));
          if (op.valid) assert (u_psum.target_hot_q[t-1] == (leaf ? t == 1 : op.stage == 4'(t - 1)));
        end
        for (int l = 0; l < LIST_MAX; l++) begin
          for (int t = 1; t <= STAGES; t++) begin
            if (op.valid && op.stage == 4'(t)) assert (u_psum.read_hot_q[l] == LIST_MAX'(1) << qptr[l][t]);
            if (op.valid && op.stage == 4'(t - 1)) assert (u_psum.other_hot_q[l] == LIST_MAX'(1) << qptr[l][t]);
          end
        end
      end
    end
  end

`endif

endmodule : tk_ptr_props
