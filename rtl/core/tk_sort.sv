// Path metric sorter

module tk_sort
  import tk_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         clk_core,
    input  logic       [LIST_MAX-1:0]                    clk_path,
    input  logic                                         core_gate_en,
    input  logic       [LIST_MAX-1:0]                    core_path_gate_en,
    input  logic       [LIST_MAX-1:0]                    core_path_used,
    input  logic                                         core_gate_test,
    input  logic                                         rst_n,
    input  logic                                         flush,
    input  logic                                         core_sort_start,
    input  logic       [         1:0]                    core_sort_list_log,
    input  tk_op_t                                       walk_sort_op_s0,
    input  tk_op_t                                       walk_sort_op_s1,
    input  logic                                         crc_sort_halt,
    input  logic       [LIST_MAX-1:0][        LLR_W-1:0] llrpe_sort_alpha,
    input  logic       [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] llrpe_core_node_hard,
    input  logic       [LIST_MAX-1:0][         PM_W-1:0] llrpe_sort_node_pen0,
    input  logic       [LIST_MAX-1:0][         PM_W-1:0] llrpe_sort_node_pen1,
    input  logic       [LIST_MAX-1:0][   FAST_REL_W-1:0] llrpe_sort_rel_mag,
    input  logic       [LIST_MAX-1:0][   FAST_REL_W-1:0] llrpe_sort_rel0_mag,
    input  logic       [LIST_MAX-1:0][   FAST_POS_W-1:0] llrpe_sort_rel_pos,
    input  logic       [LIST_MAX-1:0][   FAST_POS_W-1:0] llrpe_sort_rel0_pos,
    input  logic       [LIST_MAX-1:0]                    crc_sort_fail,
    output tk_select_t                                   sort_core_select,
    output logic       [LIST_MAX-1:0][     LIST_MAX-1:0] sort_core_parent_hot,
    output logic       [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] sort_core_node_x,
    output logic       [LIST_MAX-1:0]                    sort_crc_live,
    output logic       [LIST_MAX-1:0][         PM_W-1:0] sort_crc_metric,
    output logic       [  NORM_W-1:0]                    sort_crc_norm
);

  localparam int CANDS = 2 * LIST_MAX;
  localparam int RANK_W = LIST_W + 1;
  localparam int SUM_W = PM_W + 1;
  localparam int PAIRS = CANDS * (CANDS - 1) / 2;
  localparam int GROUPS = CANDS / 4;

  logic [1:0] list_log_start;
  logic [1:0] list_log_q;
  logic [RANK_W-1:0] list_size;
  logic [LIST_MAX-1:0] slot_enable;

  logic [LIST_MAX-1:0] cost_leaf_q;
  logic [LIST_MAX-1:0] cost_crc_leaf_q;
  logic [LIST_MAX-1:0] cost_rep_q;
  logic [LIST_MAX-1:0] cost_rate1_q;
  logic [LIST_MAX-1:0] cost_spc_first_q;
  logic [LIST_MAX-1:0] cost_spc_q;
  logic identity_q;

  logic run;
  logic op_select;
  logic op_identity;
  logic op_step;
  logic cand_phase;
  logic compare_phase;
  logic rank_phase;
  logic select_phase;
  logic wait_phase;
  logic add_zero;
  logic node_commit;
  logic step_apply;
  logic fold_apply;

  logic [LIST_MAX-1:0] live_q;
  logic [LIST_MAX-1:0][PM_W-1:0] metric_q;
  logic [NORM_W-1:0] norm_q;
  logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] x_q;
  logic [LIST_MAX-1:0] flipped_q;
  logic pending_q;
  logic start_q;
  logic step_en;
  logic [LIST_MAX-1:0] live_en;
  logic [LIST_MAX-1:0] metric_en;
  logic [LIST_MAX-1:0] x_en;

  logic [LIST_MAX-1:0][PM_W-1:0] cost_zero;
  logic [LIST_MAX-1:0][PM_W-1:0] cost_one;
  logic [LIST_MAX-1:0][SUM_W-1:0] spc_sum;
  logic [LIST_MAX-1:0][PM_W-1:0] leaf_penalty;
  logic [LIST_MAX-1:0] decide;
  logic [LIST_MAX-1:0] erasure;
  logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] flip;

  logic [CANDS-1:0][SUM_W-1:0] cand_sum;
  logic [PAIRS-1:0] lower_first;
  logic [CANDS-1:0][PM_W-1:0] cand_metric;
  logic [CANDS-1:0] cand_valid;
  logic [CANDS-1:0][CANDS-1:0] ahead;
  logic [CANDS-1:0][PM_W-1:0] cand_metric_q;
  logic [CANDS-1:0] cand_valid_q;
  logic [CANDS-1:0] survive_d;
  logic [CANDS-1:0] survive_q;
  logic [LIST_MAX-1:0] decide_q;
  logic [LIST_MAX-1:0] erasure_q;
  logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] flip_q;

  logic [CANDS-1:0] survive;
  logic [LIST_MAX-1:0] keep;
  logic [LIST_MAX-1:0] pair;
  logic [LIST_MAX-1:0] slot_free;
  logic [LIST_MAX-1:0][RANK_W-1:0] free_before;
  logic [LIST_MAX-1:0][RANK_W-1:0] pair_before;
  logic [RANK_W-1:0] live_count;
  logic [RANK_W:0] cand_count;
  logic [RANK_W-1:0] survivors;
  logic [LIST_MAX-1:0][RANK_W-1:0] room;
  logic [LIST_MAX-1:0][RANK_W-1:0] keep_after;
  logic [LIST_MAX-1:0] taken;
  logic [LIST_MAX-1:0] assign_free;
  logic [LIST_MAX-1:0] assign_pair;
  logic [LIST_MAX-1:0] assign_self;
  logic [LIST_MAX-1:0] assign_live;
  logic [LIST_MAX-1:0] assign_bit;
  logic [LIST_MAX-1:0] assign_erase;

  logic [LIST_MAX-1:0] select_free_q;
  logic [LIST_MAX-1:0] select_pair_q;
  logic [LIST_MAX-1:0] select_self_q;
  logic [LIST_MAX-1:0][RANK_W-1:0] free_before_q;
  logic [LIST_MAX-1:0][RANK_W-1:0] pair_before_q;
  logic [LIST_MAX-1:0] select_live_q;
  logic [LIST_MAX-1:0] select_bit_q;
  logic [LIST_MAX-1:0] select_erase_q;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] select_hot;
  logic [LIST_MAX-1:0][LIST_W-1:0] select_parent;

  logic [LIST_MAX-1:0][PM_W-1:0] select_metric;
  logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] select_x;
  logic [LIST_MAX-1:0] select_flipped;
  logic [LIST_MAX-1:0][PM_W-1:0] zero_metric;
  logic step_normalize;
  logic [LIST_MAX-1:0] pruned_live;
  logic fold_normalize;
  logic unused_op;

  // Add with saturation at the metric limit
  function automatic logic [PM_W-1:0] add_sat(input logic [PM_W-1:0] metric,
                                              input logic [PM_W-1:0] cost);
    logic [SUM_W-1:0] sum;
    sum = {1'b0, metric} + {1'b0, cost};
    return sum[PM_W] ? PM_W'(PM_MAX) : sum[PM_W-1:0];
  endfunction

  // Add two sums through a parallel-prefix carry network
  function automatic logic [SUM_W-1:0] prefix_add(input logic [SUM_W-1:0] a,
                                                  input logic [SUM_W-1:0] b);
    logic [SUM_W-1:0] generate_bits;
    logic [SUM_W-1:0] propagate_bits;
    logic [SUM_W-1:0] next_generate;
    logic [SUM_W-1:0] next_propagate;
    generate_bits = a & b;
    propagate_bits = a ^ b;
    for (int d = 1; d < SUM_W; d = d * 2) begin
      next_generate = generate_bits;
      next_propagate = propagate_bits;
      for (int i = d; i < SUM_W; i++) begin
        next_generate[i] = generate_bits[i] | (propagate_bits[i] & generate_bits[i-d]);
        next_propagate[i] = propagate_bits[i] & propagate_bits[i-d];
      end
      generate_bits = next_generate;
      propagate_bits = next_propagate;
    end
    return (a ^ b) ^ {generate_bits[SUM_W-2:0], 1'b0};
  endfunction

  // Carries of a three-operand sum, one place up
  function automatic logic [SUM_W-2:0] majority_bits(input logic [SUM_W-2:0] a,
                                                     input logic [SUM_W-2:0] b,
                                                     input logic [SUM_W-2:0] c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  // Count set bits by nibbles, then add the nibble counts in a balanced tree
  function automatic logic [RANK_W-1:0] count_ones(input logic [CANDS-1:0] bits);
    logic [GROUPS-1:0][RANK_W-1:0] partial;
    logic [3:0] nibble;
    for (int n = 0; n < GROUPS; n++) begin
      nibble = 4'(bits >> (4 * n));
      case (nibble)
        4'b0000: partial[n] = RANK_W'(0);
        4'b0001, 4'b0010, 4'b0100, 4'b1000: partial[n] = RANK_W'(1);
        4'b0111, 4'b1011, 4'b1101, 4'b1110: partial[n] = RANK_W'(3);
        4'b1111: partial[n] = RANK_W'(4);
        default: partial[n] = RANK_W'(2);
      endcase
    end
    for (int width = GROUPS; width > 1; width = width / 2) begin
      for (int k = 0; k < width / 2; k++) partial[k] = partial[2*k] + partial[2*k+1];
    end
    return partial[0];
  endfunction

  // Number the candidate pairs, j below i
  function automatic int pair_index(input int i, input int j);
    return i * (i - 1) / 2 + j;
  endfunction

  // Name one node position as a one-hot word
  function automatic logic [FAST_SIZE_MAX-1:0] position_hot(input logic [FAST_POS_W-1:0] pos);
    logic [FAST_SIZE_MAX-1:0] hot;
    hot = '0;
    hot[pos] = 1'b1;
    return hot;
  endfunction

  // Clamp the list size to the build
  if (LIST_W >= 3) begin : g_list_full
    assign list_log_start = core_sort_list_log;
  end else begin : g_list_clamp
    assign list_log_start = (core_sort_list_log > 2'(LIST_W)) ? 2'(LIST_W) : core_sort_list_log;
  end

  assign list_size = RANK_W'(1) << list_log_q;

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_slot_enable
    assign slot_enable[l] = (RANK_W'(l) < list_size);
  end

  // Decode the operation
  assign run = walk_sort_op_s1.valid && !crc_sort_halt;
  assign op_select = walk_sort_op_s1.op inside {OP_LEAF_INFO, OP_REP, OP_RATE1, OP_SPC};
  assign op_step = walk_sort_op_s1.op inside {OP_RATE1, OP_SPC};
  assign op_identity = identity_q;

  assign cand_phase = run && op_select && (walk_sort_op_s1.phase == PH_CAND);
  assign compare_phase = run && op_select && (walk_sort_op_s1.phase == PH_CMP);
  assign rank_phase = run && op_select && (walk_sort_op_s1.phase == PH_RANK);
  assign select_phase = run && op_select && (walk_sort_op_s1.phase == PH_SEL);
  assign wait_phase = run && op_step && (walk_sort_op_s1.phase == PH_WAIT);
  assign add_zero = run && ((walk_sort_op_s1.op == OP_LEAF_FROZEN) ||
      ((walk_sort_op_s1.op == OP_RATE0) && (walk_sort_op_s1.phase == PH_COMMIT)));
  assign node_commit = run && op_step && (walk_sort_op_s1.phase == PH_COMMIT);

  // Steps normalize at once, every other selection after its fails are in
  assign step_apply = select_phase && op_step;
  assign fold_apply = (select_phase && !op_step) || add_zero || node_commit;

  assign unused_op = ^{walk_sort_op_s1.stage, walk_sort_op_s1.chunk, walk_sort_op_s1.first,
      walk_sort_op_s1.last, walk_sort_op_s1.right, walk_sort_op_s1.leaf, walk_sort_op_s1.info,
      walk_sort_op_s1.crc, walk_sort_op_s0.valid, walk_sort_op_s0.stage, walk_sort_op_s0.chunk,
      walk_sort_op_s0.phase, walk_sort_op_s0.first, walk_sort_op_s0.last, walk_sort_op_s0.right,
      walk_sort_op_s0.leaf, walk_sort_op_s0.info, clk, core_gate_en, core_path_gate_en,
      core_gate_test};

  // Decode the candidate costs of the next operation a cycle early, to keep the operation
  // decode off the candidate sums. Every slot has its own copy of the decode to keep the
  // fan-out of each flag within one slot's cost selects. The decode loads while an operation is
  // in flight or just left, because an idle walk drives an all-zero operation.
  assign step_en = walk_sort_op_s0.valid || walk_sort_op_s1.valid;

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      cost_leaf_q <= '0;
      cost_crc_leaf_q <= '0;
      cost_rep_q <= '0;
      cost_rate1_q <= '0;
      cost_spc_first_q <= '0;
      cost_spc_q <= '0;
      identity_q <= 1'b0;
    end else if (flush) begin
      cost_leaf_q <= '0;
      cost_crc_leaf_q <= '0;
      cost_rep_q <= '0;
      cost_rate1_q <= '0;
      cost_spc_first_q <= '0;
      cost_spc_q <= '0;
      identity_q <= 1'b0;
    end else if (step_en) begin
      cost_leaf_q <= {LIST_MAX{(walk_sort_op_s0.op == OP_LEAF_INFO) && !walk_sort_op_s0.crc}};
      cost_crc_leaf_q <= {LIST_MAX{(walk_sort_op_s0.op == OP_LEAF_INFO) && walk_sort_op_s0.crc}};
      cost_rep_q <= {LIST_MAX{walk_sort_op_s0.op == OP_REP}};
      cost_rate1_q <= {LIST_MAX{walk_sort_op_s0.op == OP_RATE1}};
      cost_spc_first_q <= {LIST_MAX{
          (walk_sort_op_s0.op == OP_SPC) && (walk_sort_op_s0.step == '0)}};
      cost_spc_q <= {LIST_MAX{
          (walk_sort_op_s0.op == OP_SPC) && (walk_sort_op_s0.step != '0)}};
      identity_q <= ((walk_sort_op_s0.op inside {OP_LEAF_INFO, OP_REP}) && walk_sort_op_s0.crc)
                    || ((walk_sort_op_s0.op == OP_SPC) && (walk_sort_op_s0.step == '0));
    end
  end

  // Form the costs of both candidates of every slot
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_cost
    logic negative;
    logic [LLR_W-1:0] magnitude;
    logic [PM_W-1:0] rel;
    logic [PM_W-1:0] rel0;

    assign negative = llrpe_sort_alpha[l][LLR_W-1];
    assign magnitude = negative ? (~llrpe_sort_alpha[l] + LLR_W'(1)) : llrpe_sort_alpha[l];
    assign leaf_penalty[l] = negative ? PM_W'(magnitude) : '0;
    assign rel = PM_W'(llrpe_sort_rel_mag[l]);
    assign rel0 = PM_W'(llrpe_sort_rel0_mag[l]);

    // Select the costs. The decode flags are one-hot, so the selects are plain AND-OR terms.
    always_comb begin
      cost_zero[l] = ({PM_W{cost_leaf_q[l]}} & leaf_penalty[l])
                     | ({PM_W{cost_rep_q[l]}} & llrpe_sort_node_pen0[l]);
      cost_one[l] = ({PM_W{cost_leaf_q[l] && !negative}} & PM_W'(magnitude))
                    | ({PM_W{cost_rep_q[l]}} & llrpe_sort_node_pen1[l])
                    | ({PM_W{cost_rate1_q[l]}} & rel)
                    | ({PM_W{cost_spc_first_q[l]}} & rel0);
    end

    // Take the node decisions
    always_comb begin
      decide[l] = 1'b0;
      erasure[l] = 1'b0;
      flip[l] = '0;
      if (cost_crc_leaf_q[l]) begin
        decide[l]  = negative;
        erasure[l] = (llrpe_sort_alpha[l] == '0);
      end
      if (cost_rep_q[l]) begin
        decide[l] = (llrpe_sort_node_pen1[l] < llrpe_sort_node_pen0[l]);
      end
      if (cost_rate1_q[l]) begin
        flip[l] = position_hot(llrpe_sort_rel_pos[l]);
      end
      if (cost_spc_first_q[l]) begin
        decide[l] = ^x_q[l];
        flip[l] = position_hot(llrpe_sort_rel0_pos[l]);
      end
      if (cost_spc_q[l]) begin
        flip[l] = (position_hot(llrpe_sort_rel_pos[l])) |
            (position_hot(llrpe_sort_rel0_pos[l]));
      end
    end

    // Add an SPC step's cost and the metric in one sum, once with the magnitude of r_0 added
    // and once with it taken away as its inverse plus one. The flip state only picks one of
    // the two, so it stays off the adders. The least reliable position is the first of the
    // order, so the difference never goes below zero.
    always_comb begin
      logic [SUM_W-1:0] term_metric;
      logic [SUM_W-1:0] term_rel;
      logic [SUM_W-1:0] term_plus;
      logic [SUM_W-1:0] term_minus;
      logic [SUM_W-1:0] spc_plus;
      logic [SUM_W-1:0] spc_minus;

      term_metric = {1'b0, metric_q[l]};
      term_rel = SUM_W'(rel);
      term_plus = SUM_W'(rel0);
      term_minus = ~SUM_W'(rel0);
      spc_plus = prefix_add(term_metric ^ term_rel ^ term_plus,
                            {majority_bits(term_metric[SUM_W-2:0], term_rel[SUM_W-2:0],
                                           term_plus[SUM_W-2:0]), 1'b0});
      spc_minus = prefix_add(term_metric ^ term_rel ^ term_minus,
                             {majority_bits(term_metric[SUM_W-2:0], term_rel[SUM_W-2:0],
                                            term_minus[SUM_W-2:0]), 1'b1});
      spc_sum[l] = flipped_q[l] ? spc_minus : spc_plus;
    end

    assign cand_sum[2*l] = prefix_add({1'b0, metric_q[l]}, {1'b0, cost_zero[l]});
    assign cand_sum[2*l+1] = cost_spc_q[l] ? spc_sum[l]
                                        : prefix_add({1'b0, metric_q[l]}, {1'b0, cost_one[l]});
    assign cand_valid[2*l] = live_q[l] && slot_enable[l];
    assign cand_valid[2*l+1] = live_q[l] && slot_enable[l];
  end

  // Saturate the candidate metrics. A sum of exactly 4095 needs no select, so the carry out
  // alone decides.
  for (genvar i = 0; i < CANDS; i++) begin : g_saturate
    assign cand_metric[i] = cand_sum[i][PM_W] ? PM_W'(PM_MAX) : cand_sum[i][PM_W-1:0];
  end

  // Register the saturated candidates and the node decisions
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= '0;
    end else if (flush || start_q) begin
      cand_valid_q <= '0;
    end else if (cand_phase) begin
      cand_valid_q <= cand_valid;
    end
  end

  always_ff @(posedge clk_core) begin
    if (cand_phase) begin
      cand_metric_q <= cand_metric;
      decide_q <= decide;
      erasure_q <= erasure;
      flip_q <= flip;
    end
  end

  // Compare every candidate pair once, ties to the lower index
  for (genvar i = 0; i < CANDS; i++) begin : g_ahead_row
    for (genvar j = 0; j < CANDS; j++) begin : g_ahead_col
      if (j < i) begin : g_lower
        assign lower_first[pair_index(i, j)] = (cand_metric_q[j] <= cand_metric_q[i]);
        assign ahead[i][j] = cand_valid_q[j] && lower_first[pair_index(i, j)];
      end else if (j > i) begin : g_upper
        assign ahead[i][j] = cand_valid_q[j] && !lower_first[pair_index(j, i)];
      end else begin : g_self
        assign ahead[i][j] = 1'b0;
      end
    end
  end

  // Rank the candidates and keep the first L, fewer than L ahead of each
  always_comb begin
    for (int i = 0; i < CANDS; i++) begin
      logic [RANK_W-1:0] ahead_count;
      logic in_list;
      ahead_count = count_ones(ahead[i]);
      case (list_log_q)
        2'd0: in_list = (ahead_count == '0);
        2'd1: in_list = (ahead_count[RANK_W-1:1] == '0);
        2'd2: in_list = (ahead_count[RANK_W-1:2] == '0);
        default: in_list = ((ahead_count >> 3) == '0);
      endcase
      survive_d[i] = cand_valid_q[i] && in_list;
    end
  end

  always_ff @(posedge clk_core) begin
    if (compare_phase) begin
      survive_q <= survive_d;
    end
  end

  // Pair the survivors by parent slot
  always_comb begin
    survive = survive_q;
    for (int l = 0; l < LIST_MAX; l++) begin
      keep[l] = survive[2*l] || survive[2*l+1];
      pair[l] = survive[2*l] && survive[2*l+1];
      slot_free[l] = slot_enable[l] && !keep[l];
    end
  end

  // Count free slots and double survivors below every slot for the parent map
  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      free_before[l] = '0;
      pair_before[l] = '0;
      for (int b = 0; b < l; b++) begin
        free_before[l] = free_before[l] + RANK_W'(slot_free[b]);
        pair_before[l] = pair_before[l] + RANK_W'(pair[b]);
      end
    end
  end

  // Count the survivors from the candidates alone, the first L of them or all. The free
  // slots below slot l are l less the kept ones, and the pairs are the survivors less all kept
  // slots, so free slot l is taken exactly when l plus the kept slots above it stays below the
  // survivor count. Only the short count above each slot then waits for the ranks.
  always_comb begin
    live_count = '0;
    for (int l = 0; l < LIST_MAX; l++) live_count = live_count + RANK_W'(cand_valid_q[2*l]);
    cand_count = {live_count, 1'b0};
    survivors = (cand_count > {1'b0, list_size}) ? list_size : cand_count[RANK_W-1:0];
    for (int l = 0; l < LIST_MAX; l++) begin
      room[l] = (survivors > RANK_W'(l)) ? survivors - RANK_W'(l) : '0;
      keep_after[l] = '0;
      for (int b = l + 1; b < LIST_MAX; b++) keep_after[l] = keep_after[l] + RANK_W'(keep[b]);
      taken[l] = slot_free[l] && (keep_after[l] < room[l]);
    end
  end

  // Settle every slot's fate, or keep it as its own in a step that splits
  // nothing. Free slots go to second survivors in order, so a free slot with
  // fewer free slots below it than there are pairs is taken.
  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      if (op_identity) begin
        assign_free[l]  = 1'b0;
        assign_pair[l]  = 1'b0;
        assign_self[l]  = 1'b1;
        assign_live[l]  = live_q[l];
        assign_bit[l]   = live_q[l] && decide_q[l];
        assign_erase[l] = live_q[l] && erasure_q[l];
      end else begin
        assign_free[l]  = slot_free[l];
        assign_pair[l]  = pair[l];
        assign_self[l]  = !taken[l];
        assign_live[l]  = keep[l] || !assign_self[l];
        assign_bit[l]   = keep[l] ? !survive[2*l] : !assign_self[l];
        assign_erase[l] = 1'b0;
      end
    end
  end

  // Register the slot assignment ahead of its cycle
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      select_free_q  <= '0;
      select_pair_q  <= '0;
      select_self_q  <= '0;
      select_live_q  <= '0;
      select_bit_q   <= '0;
      select_erase_q <= '0;
    end else if (flush) begin
      select_free_q  <= '0;
      select_pair_q  <= '0;
      select_self_q  <= '0;
      select_live_q  <= '0;
      select_bit_q   <= '0;
      select_erase_q <= '0;
    end else if (rank_phase) begin
      select_free_q  <= assign_free;
      select_pair_q  <= assign_pair;
      select_self_q  <= assign_self;
      select_live_q  <= assign_live;
      select_bit_q   <= assign_bit;
      select_erase_q <= assign_erase;
    end
  end

  always_ff @(posedge clk_core) begin
    if (rank_phase) begin
      free_before_q <= free_before;
      pair_before_q <= pair_before;
    end
  end

  // Match free slots with pairs of the same order, so that only an equality
  // of two registered counts stands between the flops and the parent map
  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      select_parent[l] = '0;
      for (int p = 0; p < LIST_MAX; p++) begin
        select_hot[l][p] = (select_free_q[l] && select_pair_q[p] &&
                            (free_before_q[l] == pair_before_q[p])) ||
            (select_self_q[l] && (p == l));
        if (select_hot[l][p]) begin
          select_parent[l] = select_parent[l] | LIST_W'(p);
        end
      end
    end
  end

  assign sort_core_select.valid = select_phase;
  assign sort_core_select.live = select_live_q;
  assign sort_core_select.parent = select_parent;
  assign sort_core_select.bit_value = select_bit_q;
  assign sort_core_select.erase = select_erase_q;
  assign sort_core_parent_hot = select_hot;

  // Take each slot's metric, x and flip state from its parent's chosen candidate
  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      select_metric[l] = '0;
      select_x[l] = '0;
      select_flipped[l] = 1'b0;
      for (int p = 0; p < LIST_MAX; p++) begin
        if (select_hot[l][p]) begin
          select_metric[l] = select_metric[l] | cand_metric_q[2*p+int'(select_bit_q[l])];
          select_x[l] = select_x[l] | (x_q[p] ^ (select_bit_q[l] ? flip_q[p] : '0));
          select_flipped[l] = select_flipped[l] | flipped_q[p];
        end
      end
      select_flipped[l] = ((walk_sort_op_s1.step == '0) ? 1'b0 : select_flipped[l]) ^
          select_bit_q[l];
    end
  end

  always_comb begin
    step_normalize = |select_live_q;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (select_live_q[l] && !select_metric[l][PM_W-1]) begin
        step_normalize = 1'b0;
      end
    end
  end

  // Add the Rate-0 or frozen-leaf cost to every slot
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_zero
    assign zero_metric[l] = add_sat(
        metric_q[l], (walk_sort_op_s1.op == OP_RATE0) ? llrpe_sort_node_pen0[l] : leaf_penalty[l]
    );
  end

  // Normalize once the fails of the last leaf or node are in
  assign pruned_live = live_q & ~crc_sort_fail;

  always_comb begin
    fold_normalize = pending_q && !crc_sort_halt && (|pruned_live);
    for (int l = 0; l < LIST_MAX; l++) begin
      if (pruned_live[l] && !metric_q[l][PM_W-1]) begin
        fold_normalize = 1'b0;
      end
    end
  end

  // Note the job's list size and the pending fold
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      list_log_q <= '0;
    end else if (flush) begin
      pending_q <= 1'b0;
      list_log_q <= '0;
    end else if (core_sort_start) begin
      pending_q <= 1'b0;
      list_log_q <= list_log_start;
    end else if (fold_apply || pending_q) begin
      pending_q <= fold_apply;
    end
  end

  // Update the live set. A slot changes only at a selection or when it fails, and a slot that
  // the job does not use is never set after the start.
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_live
    logic slot_live_q;

    assign live_en[l] = core_path_used[l] && (select_phase || (live_q[l] && crc_sort_fail[l]));

    always_ff @(posedge clk_path[l] or negedge rst_n) begin
      if (!rst_n) begin
        slot_live_q <= 1'b0;
      end else if (flush) begin
        slot_live_q <= 1'b0;
      end else if (core_sort_start) begin
        slot_live_q <= (l == 0);
      end else if (live_en[l]) begin
        slot_live_q <= select_phase ? select_live_q[l] : pruned_live[l];
      end
    end

    assign live_q[l] = slot_live_q;
  end

  // Clear the metrics in the cycle after the start handshake, which keeps the handshake off the
  // metric enables. The walk's first operation is an F at the root, so no metric is read or
  // written in that cycle.
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else if (flush) begin
      start_q <= 1'b0;
    end else if (core_sort_start || start_q) begin
      start_q <= core_sort_start;
    end
  end

  // Update the metrics of the slots that the job uses
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_metric
    logic [PM_W-1:0] slot_metric_q;

    assign metric_en[l] = core_path_used[l] && (start_q || select_phase || add_zero
                                                || fold_normalize);

    always_ff @(posedge clk_path[l] or negedge rst_n) begin
      if (!rst_n) begin
        slot_metric_q <= '0;
      end else if (flush) begin
        slot_metric_q <= '0;
      end else if (metric_en[l]) begin
        if (start_q) begin
          slot_metric_q <= '0;
        end else if (select_phase) begin
          slot_metric_q <= select_metric[l];
          if (step_apply && step_normalize) begin
            slot_metric_q[PM_W-1] <= 1'b0;
          end
        end else if (add_zero) begin
          slot_metric_q <= zero_metric[l];
        end else begin
          slot_metric_q[PM_W-1] <= 1'b0;
        end
      end
    end

    assign metric_q[l] = slot_metric_q;
  end

  // Count the normalizations
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      norm_q <= '0;
    end else if (flush || start_q) begin
      norm_q <= '0;
    end else if (((step_apply && step_normalize) || fold_normalize) && (norm_q != '1)) begin
      norm_q <= norm_q + NORM_W'(1);
    end
  end

  // Keep every slot's codeword of a Rate-1 or SPC node
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_x
    logic [FAST_SIZE_MAX-1:0] slot_x_q;
    logic slot_flipped_q;

    assign x_en[l] = core_path_used[l] && (wait_phase || step_apply);

    always_ff @(posedge clk_path[l]) begin
      if (x_en[l]) begin
        if (wait_phase) begin
          slot_x_q <= llrpe_core_node_hard[l];
          slot_flipped_q <= 1'b0;
        end else begin
          slot_x_q <= select_x[l];
          slot_flipped_q <= select_flipped[l];
        end
      end
    end

    assign x_q[l] = slot_x_q;
    assign flipped_q[l] = slot_flipped_q;
  end

  assign sort_core_node_x = x_q;
  assign sort_crc_live = live_q;
  assign sort_crc_metric = metric_q;
  assign sort_crc_norm = norm_q;

endmodule : tk_sort
