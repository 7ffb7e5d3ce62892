// CRC check, pruning and result

module tk_crc
  import tk_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                clk_core,
    input  logic            [  LIST_MAX-1:0]                    clk_path,
    input  logic                                                core_gate_en,
    input  logic            [  LIST_MAX-1:0]                    core_path_gate_en,
    input  logic            [  LIST_MAX-1:0]                    core_path_used,
    input  logic                                                core_gate_test,
    input  logic                                                rst_n,
    input  logic                                                flush,
    input  logic                                                core_crc_start,
    input  tk_core_job_t                                        core_crc_job,
    input  logic                                                fset_core_wr_valid,
    input  logic            [SET_ADDR_W-1:0]                    fset_core_wr_addr,
    input  logic            [          63:0]                    fset_core_wr_data,
    input  tk_op_t                                              walk_crc_op_s1,
    input  logic                                                walk_crc_end,
    input  tk_select_t                                          sort_core_select,
    input  logic            [  LIST_MAX-1:0][FAST_SIZE_MAX-1:0] sort_core_node_x,
    input  logic            [  LIST_MAX-1:0]                    sort_crc_live,
    input  logic            [  LIST_MAX-1:0][         PM_W-1:0] sort_crc_metric,
    input  logic            [    NORM_W-1:0]                    sort_crc_norm,
    output logic            [  LIST_MAX-1:0]                    crc_sort_fail,
    output logic                                                crc_core_halt,
    output logic                                                crc_core_done,
    output tk_core_result_t                                     crc_core_result
);

  localparam int BANK_W = FAST_POS_W;
  localparam int REL_SUM_W = PM_W + NORM_W;
  localparam int PARITY_FIRST = RNTI_W;

  logic [K_W-1:0] set_crc_k;
  logic set_crc_bcast;
  logic [CRC_W-1:0] set_crc_syndrome_init;
  logic [FAST_SIZE_MAX-1:0][CRC_W-1:0] set_crc_column_q;
  logic [CRC_W-1:0] set_crc_check_q;
  logic [K_MAX-1:0] set_crc_window_q;
  logic [K_MAX-1:0][K_W-1:0] set_crc_inverse;

  logic init_q;
  logic running_q;
  logic early_term_q;
  logic [CARRIER_W-1:0] carrier_q;
  logic [ATTEMPT_W-1:0] attempt_q;
  logic [RNTIS-1:0] rnti_mask_q;
  logic [RNTIS-1:0][RNTI_W-1:0] rnti_q;

  logic leaf_fold;
  logic node_fold;
  logic path_move;
  logic state_write;
  logic [BANK_W-1:0] leaf_offset;
  logic single_q;
  logic [BANK_W-1:0] bank_shift_q;
  logic [CRC_W-1:0] parity_positions;
  logic [CRC_W-1:0] masked_positions;

  logic [LIST_MAX-1:0][CRC_W-1:0] syndrome_q;
  logic [LIST_MAX-1:0][RNTIS-1:0] mask_q;
  logic [LIST_MAX-1:0][K_MAX-1:0] decided_q;
  logic [LIST_MAX-1:0] fail_q;
  logic [LIST_MAX-1:0] path_en;
  logic fold;

  logic [LIST_MAX-1:0][CRC_W-1:0] syndrome_next;
  logic [LIST_MAX-1:0][RNTIS-1:0] mask_next;
  logic [LIST_MAX-1:0][K_MAX-1:0] decided_next;
  logic [LIST_MAX-1:0] fail_next;

  logic [LIST_MAX-1:0] winner;
  logic [K_MAX-1:0] pick_decided;
  logic [RNTIS-1:0] pick_mask;
  logic [K_MAX-1:0] win_decided_q;
  logic [RNTIS-1:0] win_mask_q;
  logic found_q;
  logic [PM_W-1:0] win_metric_q;
  logic [NORM_W-1:0] win_norm_q;
  logic end_d1_q;
  logic end_d2_q;
  logic done_q;
  logic [COST_W-1:0] cycles_q;

  logic [K_MAX-1:0] win_bits;
  logic [RNTI_IDX_W-1:0] win_rnti;
  logic [REL_SUM_W-1:0] rel_sum;
  logic [REL_W-1:0] rel_metric;
  logic found_r_q;
  logic [RNTI_IDX_W-1:0] rnti_index_q;
  logic [REL_W-1:0] rel_metric_q;
  logic [K_MAX-1:0] bits_q;

  logic unused_inputs;

  assign unused_inputs = ^{core_crc_job.mode, core_crc_job.list_log, core_crc_job.predicted,
      walk_crc_op_s1.first, walk_crc_op_s1.last, walk_crc_op_s1.right, walk_crc_op_s1.leaf,
      walk_crc_op_s1.step, walk_crc_op_s1.stage, walk_crc_op_s1.chunk,
      sort_core_select.live, core_path_gate_en};

  tk_crc_set u_set (
      .clk                  (clk),
      .clk_core             (clk_core),
      .core_gate_en         (core_gate_en),
      .core_gate_test       (core_gate_test),
      .rst_n                (rst_n),
      .flush                (flush),
      .core_crc_start       (core_crc_start),
      .fset_core_wr_valid   (fset_core_wr_valid),
      .fset_core_wr_addr    (fset_core_wr_addr),
      .fset_core_wr_data    (fset_core_wr_data),
      .walk_crc_op_s1       (walk_crc_op_s1),
      .crc_set_halt         (crc_core_halt),
      .set_crc_k            (set_crc_k),
      .set_crc_bcast        (set_crc_bcast),
      .set_crc_syndrome_init(set_crc_syndrome_init),
      .set_crc_column_q     (set_crc_column_q),
      .set_crc_check_q      (set_crc_check_q),
      .set_crc_window_q     (set_crc_window_q),
      .set_crc_inverse      (set_crc_inverse)
  );

  // Start the attempt and latch its tags
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= 1'b0;
      running_q <= 1'b0;
      carrier_q <= '0;
      attempt_q <= '0;
    end else if (flush) begin
      init_q <= 1'b0;
      running_q <= 1'b0;
      carrier_q <= '0;
      attempt_q <= '0;
    end else begin
      if (core_crc_start || init_q) begin
        init_q <= core_crc_start;
      end
      if (core_crc_start) begin
        running_q <= 1'b1;
        carrier_q <= core_crc_job.carrier;
        attempt_q <= core_crc_job.attempt;
      end else if (done_q) begin
        running_q <= 1'b0;
      end
    end
  end

  // Load the RNTI settings while no attempt runs.
  // The subsystem's start strobe is too late to enable flops fed from the job port's hold buffers.
  // The core gate enable is in the term, so the core gate removes only edges in which they hold.
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      early_term_q <= 1'b0;
      rnti_mask_q <= '0;
      rnti_q <= '0;
    end else if (flush) begin
      early_term_q <= 1'b0;
      rnti_mask_q <= '0;
      rnti_q <= '0;
    end else if (core_gate_en && !running_q) begin
      early_term_q <= core_crc_job.early_term;
      rnti_mask_q <= core_crc_job.rnti_mask;
      rnti_q <= core_crc_job.rnti;
    end
  end

  assign crc_core_halt = running_q && early_term_q && !(|sort_crc_live);

  // Decode the folds. A leaf or REP folds its one bit with its selection, a
  // Rate-1 or SPC node folds its codeword in its commit chunk, and the
  // selections of the node's steps only move path state.
  assign leaf_fold = sort_core_select.valid && (walk_crc_op_s1.op inside {OP_LEAF_INFO, OP_REP});
  assign node_fold = walk_crc_op_s1.valid && !crc_core_halt &&
      (walk_crc_op_s1.op inside {OP_RATE1, OP_SPC}) && (walk_crc_op_s1.phase == PH_COMMIT);
  assign path_move = sort_core_select.valid;
  assign state_write = path_move || node_fold;

  // Note the node kind and the rotation from leaf order into bank order at
  // the node's first chunk, to keep the operation off the wide state writes
  assign leaf_offset = (walk_crc_op_s1.op == OP_SPC) ? BANK_W'(1) : '0;

  always_ff @(posedge clk_core) begin
    if (walk_crc_op_s1.valid && walk_crc_op_s1.first) begin
      single_q <= walk_crc_op_s1.op inside {OP_LEAF_INFO, OP_REP};
      bank_shift_q <= leaf_offset - walk_crc_op_s1.info[BANK_W-1:0];
    end
  end

  // Split the checked positions by their rule
  assign parity_positions = set_crc_bcast ? '1 : {{(CRC_W - PARITY_FIRST) {1'b1}},
                                                  {PARITY_FIRST{1'b0}}};
  assign masked_positions = set_crc_bcast ? '0 : {{(CRC_W - PARITY_FIRST) {1'b0}},
                                                  {PARITY_FIRST{1'b1}}};

  // Fold the decided bits of every path and check its CRC bits
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_fold
    logic [LIST_W-1:0] parent;
    logic [FAST_SIZE_MAX-1:0] codeword;
    logic [FAST_SIZE_MAX-1:0] leaves;
    logic [FAST_SIZE_MAX-1:0] bank_bits;
    logic [CRC_W-1:0] delta;
    logic [CRC_W-1:0] checked;
    logic [CRC_W-1:0] syndrome;
    logic [RNTIS-1:0] cleared;

    assign parent   = path_move ? sort_core_select.parent[l] : LIST_W'(l);
    assign codeword = sort_core_node_x[l];

    // Re-encode the codeword into its leaves
    always_comb begin
      leaves = codeword;
      for (int half = 1; half < FAST_SIZE_MAX; half = half * 2) begin
        for (int i = 0; i < FAST_SIZE_MAX; i++) begin
          if ((i & half) == 0) begin
            leaves[i] = leaves[i] ^ leaves[i|half];
          end
        end
      end
    end

    // Form the syndrome change and the positions to check from the operation
    // alone, so that the fold enables only gate the result
    always_comb begin
      delta = '0;
      checked = '0;
      bank_bits = '0;
      if (single_q) begin
        delta = sort_core_select.bit_value[l] ? set_crc_column_q[0] : '0;
        checked = sort_core_select.erase[l] ? '0 : set_crc_check_q;
        bank_bits = {FAST_SIZE_MAX{sort_core_select.bit_value[l]}};
      end else begin
        for (int i = 0; i < FAST_SIZE_MAX; i++) begin
          delta = delta ^ (codeword[i] ? set_crc_column_q[i] : '0);
        end
        checked = set_crc_check_q;
        for (int b = 0; b < FAST_SIZE_MAX; b++) begin
          bank_bits[b] = leaves[BANK_W'(b)+bank_shift_q];
        end
      end
    end

    // Check the CRC bits against the parity rule or the RNTIs. A check comes
    // only with a selection that keeps every slot or with a commit, so it
    // reads the path's own state and stays off the parent select.
    assign syndrome = syndrome_q[l] ^ delta;

    always_comb begin
      for (int r = 0; r < RNTIS; r++) begin
        cleared[r] = |((rnti_q[r] ^ syndrome[RNTI_W-1:0]) & masked_positions[RNTI_W-1:0] &
                       checked[RNTI_W-1:0]);
      end
    end

    assign syndrome_next[l] = syndrome_q[parent] ^ ((leaf_fold || node_fold) ? delta : '0);
    assign mask_next[l] = mask_q[parent] & ~cleared;
    assign fail_next[l] = sort_crc_live[l] && (leaf_fold || node_fold) &&
        ((|(syndrome & parity_positions & checked)) ||
         ((|(masked_positions & checked)) && !(|(mask_q[l] & ~cleared))));

    // Write the node's bits in decoding order. The selections of a node's
    // steps write its window too, and the commit overwrites it for every slot.
    always_comb begin
      for (int k = 0; k < K_MAX; k++) begin
        decided_next[l][k] = set_crc_window_q[k] ? bank_bits[k%FAST_SIZE_MAX] :
            decided_q[parent][k];
      end
    end
  end

  // Update path state at the selection edge or the node's commit edge, in the slots that the
  // job uses
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_state
    logic [CRC_W-1:0] slot_syndrome_q;
    logic [RNTIS-1:0] slot_mask_q;
    logic [K_MAX-1:0] slot_decided_q;

    assign path_en[l] = core_path_used[l] && (init_q || state_write);

    always_ff @(posedge clk_path[l]) begin
      if (path_en[l]) begin
        if (init_q) begin
          slot_syndrome_q <= set_crc_syndrome_init;
          slot_mask_q <= rnti_mask_q;
          slot_decided_q <= '0;
        end else begin
          slot_syndrome_q <= syndrome_next[l];
          slot_mask_q <= mask_next[l];
          slot_decided_q <= decided_next[l];
        end
      end
    end

    assign syndrome_q[l] = slot_syndrome_q;
    assign mask_q[l] = slot_mask_q;
    assign decided_q[l] = slot_decided_q;
  end

  // Fail the checked paths in the cycle after the fold
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      fail_q <= '0;
    end else if (flush || core_crc_start) begin
      fail_q <= '0;
    end else if (fold || (|fail_q)) begin
      fail_q <= fail_next;
    end
  end

  assign crc_sort_fail = fail_q;
  assign fold = leaf_fold || node_fold;

  // Pick the winner a cycle after the walk ends, once the last fails are pruned
  always_comb begin
    for (int i = 0; i < LIST_MAX; i++) begin
      winner[i] = sort_crc_live[i];
      for (int j = 0; j < LIST_MAX; j++) begin
        if (j < i) begin
          if (sort_crc_live[j] && (sort_crc_metric[j] <= sort_crc_metric[i])) begin
            winner[i] = 1'b0;
          end
        end else if (j > i) begin
          if (sort_crc_live[j] && (sort_crc_metric[j] < sort_crc_metric[i])) begin
            winner[i] = 1'b0;
          end
        end
      end
    end
  end

  // Take the winner's bits and mask at the pick, to keep the path select off the result
  always_comb begin
    pick_decided = '0;
    pick_mask = '0;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (winner[l]) begin
        pick_decided = pick_decided | decided_q[l];
        pick_mask = pick_mask | mask_q[l];
      end
    end
  end

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      win_decided_q <= '0;
      win_mask_q <= '0;
      found_q <= 1'b0;
      win_metric_q <= '0;
      win_norm_q <= '0;
    end else if (flush) begin
      win_decided_q <= '0;
      win_mask_q <= '0;
      found_q <= 1'b0;
      win_metric_q <= '0;
      win_norm_q <= '0;
    end else if (end_d1_q) begin
      win_decided_q <= pick_decided;
      win_mask_q <= pick_mask;
      found_q <= |sort_crc_live;
      win_metric_q <= '0;
      for (int l = 0; l < LIST_MAX; l++) begin
        if (winner[l]) begin
          win_metric_q <= sort_crc_metric[l];
        end
      end
      win_norm_q <= sort_crc_norm;
    end
  end

  // Form the result, message bits through the inverted marks
  always_comb begin
    for (int m = 0; m < K_MAX; m++) begin
      win_bits[m] = (K_W'(m) < set_crc_k) && win_decided_q[set_crc_inverse[m]];
    end
    win_rnti = '0;
    for (int r = RNTIS - 1; r >= 0; r--) begin
      if (win_mask_q[r]) begin
        win_rnti = RNTI_IDX_W'(r);
      end
    end
  end

  assign rel_sum = REL_SUM_W'(win_metric_q) + (REL_SUM_W'(win_norm_q) << (PM_W - 1));
  assign rel_metric = (rel_sum > REL_SUM_W'(2 ** REL_W - 1)) ? '1 : rel_sum[REL_W-1:0];

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      found_r_q <= 1'b0;
      rnti_index_q <= '0;
      rel_metric_q <= '0;
      bits_q <= '0;
    end else if (flush) begin
      found_r_q <= 1'b0;
      rnti_index_q <= '0;
      rel_metric_q <= '0;
      bits_q <= '0;
    end else if (end_d2_q) begin
      found_r_q <= found_q;
      rnti_index_q <= (found_q && !set_crc_bcast) ? win_rnti : '0;
      rel_metric_q <= found_q ? rel_metric : '0;
      bits_q <= found_q ? win_bits : '0;
    end
  end

  // Pulse done three cycles after the walk ends
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      end_d1_q <= 1'b0;
      end_d2_q <= 1'b0;
      done_q   <= 1'b0;
    end else if (flush) begin
      end_d1_q <= 1'b0;
      end_d2_q <= 1'b0;
      done_q   <= 1'b0;
    end else if (walk_crc_end || end_d1_q || end_d2_q || done_q) begin
      end_d1_q <= walk_crc_end && running_q;
      end_d2_q <= end_d1_q;
      done_q   <= end_d2_q;
    end
  end

  // Count cycles from the start handshake
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else if (flush) begin
      cycles_q <= '0;
    end else if (core_crc_start) begin
      cycles_q <= COST_W'(1);
    end else if (running_q && (cycles_q != '1)) begin
      cycles_q <= cycles_q + COST_W'(1);
    end
  end

  assign crc_core_done = done_q;

  always_comb begin
    crc_core_result = '0;
    crc_core_result.carrier = carrier_q;
    crc_core_result.attempt = attempt_q;
    crc_core_result.found = found_r_q;
    crc_core_result.rnti_index = rnti_index_q;
    crc_core_result.metric = rel_metric_q;
    crc_core_result.measured = cycles_q;
    crc_core_result.bits = bits_q;
  end

endmodule : tk_crc
