// Path metric sorter

module tk_sort
  import tk_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 flush,
    input  logic                                 core_sort_start,
    input  logic       [         1:0]            core_sort_list_log,
    input  tk_op_t                               walk_sort_op_s1,
    input  logic                                 crc_sort_halt,
    input  logic       [LIST_MAX-1:0][LLR_W-1:0] llrpe_sort_alpha,
    input  logic       [LIST_MAX-1:0]            crc_sort_fail,
    output tk_select_t                           sort_core_select,
    output logic       [LIST_MAX-1:0][LIST_MAX-1:0] sort_core_parent_hot,
    output logic       [LIST_MAX-1:0]            sort_crc_live,
    output logic       [LIST_MAX-1:0][ PM_W-1:0] sort_crc_metric,
    output logic       [  NORM_W-1:0]            sort_crc_norm
);

  localparam int CANDS = 2 * LIST_MAX;
  localparam int RANK_W = LIST_W + 1;
  localparam int SUM_W = PM_W + 1;

  logic [1:0] list_log_start;
  logic [1:0] list_log_q;
  logic [RANK_W-1:0] list_size;
  logic [LIST_MAX-1:0] slot_enable;

  logic leaf_frozen;
  logic info_metric;
  logic info_compare;
  logic info_select;
  logic leaf_apply;

  logic [LIST_MAX-1:0] live_q;
  logic [LIST_MAX-1:0][PM_W-1:0] metric_q;
  logic [NORM_W-1:0] norm_q;

  logic [LIST_MAX-1:0][PM_W-1:0] penalty_zero;
  logic [LIST_MAX-1:0][PM_W-1:0] penalty_one;

  logic [CANDS-1:0][PM_W-1:0] cand_metric;
  logic [CANDS-1:0] cand_valid;
  logic [CANDS-1:0][PM_W-1:0] cand_metric_q;
  logic [CANDS-1:0] cand_valid_q;

  logic [CANDS-1:0][CANDS-1:0] ahead;
  logic [CANDS-1:0][RANK_W-1:0] rank;
  logic [CANDS-1:0] survive;
  logic [LIST_MAX-1:0] keep;
  logic [LIST_MAX-1:0] pair;
  logic [LIST_MAX-1:0] slot_free;
  logic [LIST_MAX-1:0] first_q;
  logic [LIST_MAX-1:0] keep_q;
  logic [LIST_MAX-1:0] pair_q;
  logic [LIST_MAX-1:0] free_q;
  logic [LIST_MAX-1:0][RANK_W-1:0] free_before;
  logic [LIST_MAX-1:0][RANK_W-1:0] pair_before;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] take;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] take_q;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] select_hot;
  logic [RANK_W-1:0] pair_total;
  logic [LIST_MAX-1:0] self_parent;

  logic [LIST_MAX-1:0] select_live;
  logic [LIST_MAX-1:0][LIST_W-1:0] select_parent;
  logic [LIST_MAX-1:0] select_bit;
  logic info_apply_q;
  logic frozen_apply_q;
  logic [LIST_MAX-1:0][PM_W-1:0] apply_metric;

  logic [LIST_MAX-1:0] pruned_live;
  logic normalize;
  logic unused_op;

  // Count set bits by nibbles, which keeps the sums shallow
  function automatic logic [RANK_W-1:0] count_ones(input logic [CANDS-1:0] bits);
    logic [RANK_W-1:0] total;
    logic [3:0] nibble;
    total = '0;
    for (int n = 0; n < CANDS; n += 4) begin
      nibble = 4'(bits >> n);
      case (nibble)
        4'b0000: total = total + RANK_W'(0);
        4'b0001, 4'b0010, 4'b0100, 4'b1000: total = total + RANK_W'(1);
        4'b0111, 4'b1011, 4'b1101, 4'b1110: total = total + RANK_W'(3);
        4'b1111: total = total + RANK_W'(4);
        default: total = total + RANK_W'(2);
      endcase
    end
    return total;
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

  // Decode the leaf operations
  assign leaf_frozen = walk_sort_op_s1.valid && (walk_sort_op_s1.op == OP_LEAF_FROZEN) &&
      !crc_sort_halt;
  assign info_metric = walk_sort_op_s1.valid && (walk_sort_op_s1.op == OP_LEAF_INFO) &&
      (walk_sort_op_s1.chunk == 3'd0) && !crc_sort_halt;
  assign info_compare = walk_sort_op_s1.valid && (walk_sort_op_s1.op == OP_LEAF_INFO) &&
      (walk_sort_op_s1.chunk == 3'd1) && !crc_sort_halt;
  assign info_select = walk_sort_op_s1.valid && (walk_sort_op_s1.op == OP_LEAF_INFO) &&
      (walk_sort_op_s1.chunk == 3'd2) && !crc_sort_halt;

  assign unused_op = ^{walk_sort_op_s1.stage, walk_sort_op_s1.first, walk_sort_op_s1.last,
      walk_sort_op_s1.right, walk_sort_op_s1.leaf, walk_sort_op_s1.info};

  // Form penalties and candidate metrics
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_penalty
    logic negative;
    logic [LLR_W-1:0] magnitude;
    logic [SUM_W-1:0] sum_zero;
    logic [SUM_W-1:0] sum_one;

    assign negative = llrpe_sort_alpha[l][LLR_W-1];
    assign magnitude = negative ? (~llrpe_sort_alpha[l] + LLR_W'(1)) : llrpe_sort_alpha[l];
    assign penalty_zero[l] = negative ? PM_W'(magnitude) : '0;
    assign penalty_one[l] = negative ? '0 : PM_W'(magnitude);

    assign sum_zero = {1'b0, metric_q[l]} + {1'b0, penalty_zero[l]};
    assign sum_one = {1'b0, metric_q[l]} + {1'b0, penalty_one[l]};

    assign cand_metric[2*l] = sum_zero[PM_W] ? PM_W'(PM_MAX) : sum_zero[PM_W-1:0];
    assign cand_metric[2*l+1] = sum_one[PM_W] ? PM_W'(PM_MAX) : sum_one[PM_W-1:0];
    assign cand_valid[2*l] = live_q[l] && slot_enable[l];
    assign cand_valid[2*l+1] = live_q[l] && slot_enable[l];
  end

  // Register the candidates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= '0;
    end else if (flush) begin
      cand_valid_q <= '0;
    end else if (info_metric) begin
      cand_valid_q <= cand_valid;
    end
  end

  // Hold the frozen-leaf metrics here too, because no candidate is pending then
  always_ff @(posedge clk) begin
    if (info_metric || leaf_frozen) begin
      cand_metric_q <= cand_metric;
    end
  end

  // Compare every candidate pair, ties to the lower index
  for (genvar i = 0; i < CANDS; i++) begin : g_ahead_row
    for (genvar j = 0; j < CANDS; j++) begin : g_ahead_col
      if (j < i) begin : g_lower
        assign ahead[i][j] = cand_valid_q[j] && (cand_metric_q[j] <= cand_metric_q[i]);
      end else if (j > i) begin : g_upper
        assign ahead[i][j] = cand_valid_q[j] && (cand_metric_q[j] < cand_metric_q[i]);
      end else begin : g_self
        assign ahead[i][j] = 1'b0;
      end
    end
  end

  // Rank the candidates and keep the first L
  always_comb begin
    for (int i = 0; i < CANDS; i++) begin
      rank[i] = '0;
      for (int j = 0; j < CANDS; j++) begin
        rank[i] = rank[i] + RANK_W'(ahead[i][j]);
      end
      survive[i] = cand_valid_q[i] && (rank[i] < list_size);
    end
    for (int l = 0; l < LIST_MAX; l++) begin
      keep[l] = survive[2*l] || survive[2*l+1];
      pair[l] = survive[2*l] && survive[2*l+1];
      slot_free[l] = slot_enable[l] && !keep[l];
    end
  end

  // Register the survivors per parent and the free slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
      keep_q <= '0;
      pair_q <= '0;
      free_q <= '0;
    end else if (flush) begin
      first_q <= '0;
      keep_q <= '0;
      pair_q <= '0;
      free_q <= '0;
    end else if (info_compare) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        first_q[l] <= survive[2*l];
      end
      keep_q <= keep;
      pair_q <= pair;
      free_q <= slot_free;
    end
  end

  // Count free slots and double survivors below every slot
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_prefix
    localparam logic [CANDS-1:0] BELOW = CANDS'((1 << l) - 1);

    assign free_before[l] = count_ones(CANDS'(free_q) & BELOW);
    assign pair_before[l] = count_ones(CANDS'(pair_q) & BELOW);
  end

  // Hand free slots to second survivors in order. A slot that keeps its own
  // candidate, or is free beyond the last pair, is its own parent.
  assign pair_total = count_ones(CANDS'(pair_q));

  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      self_parent[l] = !free_q[l] || (free_before[l] >= pair_total);
      for (int p = 0; p < LIST_MAX; p++) begin
        take[l][p] = free_q[l] && pair_q[p] && (free_before[l] == pair_before[p]);
      end
    end
  end

  // Name every slot's parent as one-hot and in binary
  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      select_hot[l] = take[l] | (self_parent[l] ? (LIST_MAX'(1) << l) : '0);
      select_live[l] = keep_q[l] || (|take[l]);
      select_bit[l] = keep_q[l] ? !first_q[l] : (|take[l]);
      select_parent[l] = '0;
      for (int p = 0; p < LIST_MAX; p++) begin
        if (select_hot[l][p]) begin
          select_parent[l] = select_parent[l] | LIST_W'(p);
        end
      end
    end
  end

  assign sort_core_select.valid = info_select;
  assign sort_core_select.live = select_live;
  assign sort_core_select.parent = select_parent;
  assign sort_core_select.bit_value = select_bit;
  assign sort_core_parent_hot = select_hot;

  // Write the new metrics in the cycle after every leaf, together with pruning
  // and normalization, to keep the parent search and the LLR read off the
  // metric registers. No leaf follows a leaf directly, so the candidates and
  // survivors still hold then and no one reads the metrics in between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_apply_q   <= 1'b0;
      frozen_apply_q <= 1'b0;
    end else if (flush || core_sort_start) begin
      info_apply_q   <= 1'b0;
      frozen_apply_q <= 1'b0;
    end else begin
      info_apply_q   <= info_select;
      frozen_apply_q <= leaf_frozen;
    end
  end

  always_ff @(posedge clk) begin
    if (info_select) begin
      take_q <= take;
    end
  end

  // Pick every slot's new metric from its kept or taken candidate
  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      apply_metric[l] = '0;
      for (int p = 0; p < LIST_MAX; p++) begin
        if (take_q[l][p]) begin
          apply_metric[l] = apply_metric[l] | cand_metric_q[2*p+1];
        end
      end
      if (keep_q[l]) begin
        apply_metric[l] = first_q[l] ? cand_metric_q[2*l] : cand_metric_q[2*l+1];
      end
      if (frozen_apply_q) begin
        apply_metric[l] = cand_metric_q[2*l];
      end
    end
  end

  assign leaf_apply  = info_apply_q || frozen_apply_q;

  // Normalize when every path that passed the CRC allows it
  assign pruned_live = live_q & ~crc_sort_fail;

  always_comb begin
    normalize = leaf_apply && (|pruned_live);
    for (int l = 0; l < LIST_MAX; l++) begin
      if (pruned_live[l] && !apply_metric[l][PM_W-1]) begin
        normalize = 1'b0;
      end
    end
  end

  // Update path state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      metric_q <= '0;
      norm_q <= '0;
      list_log_q <= '0;
    end else if (flush) begin
      live_q <= '0;
      metric_q <= '0;
      norm_q <= '0;
      list_log_q <= '0;
    end else if (core_sort_start) begin
      live_q <= LIST_MAX'(1);
      metric_q <= '0;
      norm_q <= '0;
      list_log_q <= list_log_start;
    end else begin
      if (info_select) begin
        live_q <= select_live;
      end else begin
        live_q <= pruned_live;
        if (leaf_apply) begin
          metric_q <= apply_metric;
          if (normalize) begin
            for (int l = 0; l < LIST_MAX; l++) begin
              metric_q[l][PM_W-1] <= 1'b0;
            end
          end
        end
      end
      if (normalize && (norm_q != '1)) begin
        norm_q <= norm_q + NORM_W'(1);
      end
    end
  end

  assign sort_crc_live   = live_q;
  assign sort_crc_metric = metric_q;
  assign sort_crc_norm   = norm_q;

endmodule : tk_sort
