// Fast-node operands

module tk_llrpe_node
  import tk_pkg::*;
(
  input  logic                                            clk,
  input  logic                                            clk_core,
  input  logic [LIST_MAX-1:0]                             clk_path,
  input  logic                                            rst_n,
  input  logic                                            flush,
  input  logic                                            core_gate_en,
  input  logic [LIST_MAX-1:0]                             core_path_gate_en,
  input  logic [LIST_MAX-1:0]                             core_path_used,
  input  logic                                            decode_load,
  input  tk_op_t                                          walk_llrpe_op_s0,
  input  logic                                            crc_llrpe_halt,
  input  logic                                            select_apply,
  input  logic                                            node_sum,
  input  logic                                            node_sum_first,
  input  logic [LIST_MAX-1:0][LIST_MAX-1:0]               sort_core_parent_hot,
  input  logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0][LLR_W-1:0] node_alpha,
  output logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0]          llrpe_core_node_hard,
  output logic [LIST_MAX-1:0][PM_W-1:0]                   llrpe_sort_node_pen0,
  output logic [LIST_MAX-1:0][PM_W-1:0]                   llrpe_sort_node_pen1,
  output logic [LIST_MAX-1:0][FAST_REL_W-1:0]             llrpe_sort_rel_mag,
  output logic [LIST_MAX-1:0][FAST_REL_W-1:0]             llrpe_sort_rel0_mag,
  output logic [LIST_MAX-1:0][FAST_POS_W-1:0]             llrpe_sort_rel_pos,
  output logic [LIST_MAX-1:0][FAST_POS_W-1:0]             llrpe_sort_rel0_pos
);

  localparam int SIZE = FAST_SIZE_MAX;
  localparam int PAIRS = FAST_SIZE_MAX / 2;
  // A node has at most LIST_MAX steps, so it never reads a later order entry.
  localparam int ORDER = LIST_MAX;
  localparam int SUM_W = PM_W + 1;

  typedef struct packed {
    logic                  valid;
    logic [FAST_REL_W-1:0] mag;
    logic [FAST_POS_W-1:0] pos;
  } entry_t;

  // Operation decode of the next cycle
  logic fast_d;
  logic order_d;
  logic take_d;
  logic [ORDER-1:0] extract_hot_d;
  logic [ORDER-1:0] advance_hot_d;
  logic [SIZE-1:0] inside_d;

  // Registered operation decode
  logic read_q;
  logic order_read_q;
  logic take_q;
  logic [ORDER-1:0] extract_hot_q;
  logic [ORDER-1:0] advance_hot_q;
  logic [SIZE-1:0] inside_q;
  logic read_en;
  logic sum_en;
  logic order_en;
  logic extract_en;
  logic take_en;
  logic [LIST_MAX-1:0] copy_order;
  logic [LIST_MAX-1:0] copy_extract;
  logic [LIST_MAX-1:0] copy_take;
  logic [LIST_MAX-1:0] slot_read;
  logic [LIST_MAX-1:0] slot_sum;
  logic [LIST_MAX-1:0] slot_first;
  logic [LIST_MAX-1:0] slot_select;

  // Copy state, written by the slot of the same index at the read and fixed to the node's end
  entry_t order_next [LIST_MAX];
  entry_t winner [LIST_MAX];

  // Path state
  logic [LIST_MAX-1:0][LIST_MAX-1:0] source_hot_q;
  logic [LIST_MAX-1:0][SIZE-1:0] hard_q;
  logic [LIST_MAX-1:0][PM_W-1:0] pen0_q;
  logic [LIST_MAX-1:0][PM_W-1:0] pen1_q;
  entry_t rel_q [LIST_MAX];
  entry_t rel0_q [LIST_MAX];
  entry_t rel_source [LIST_MAX];

  logic unused_op;
  logic unused_gating;

  assign unused_op = ^{walk_llrpe_op_s0.first, walk_llrpe_op_s0.last, walk_llrpe_op_s0.right, walk_llrpe_op_s0.crc,
                       walk_llrpe_op_s0.leaf, walk_llrpe_op_s0.info, rel_q[0].valid,
                       rel0_q[0].valid};
  assign unused_gating = ^{clk, core_gate_en, core_path_gate_en};

  // Decode the next operation
  assign fast_d = walk_llrpe_op_s0.valid
                  && (walk_llrpe_op_s0.op inside {OP_RATE0, OP_REP, OP_RATE1, OP_SPC});
  assign order_d = walk_llrpe_op_s0.valid && (walk_llrpe_op_s0.op inside {OP_RATE1, OP_SPC});

  // Extract entry e in chunk 2e + 1 and mark it taken in the chunk after, so that the pair
  // counts never go through the minimum tree and back in one cycle. Entry e is read at the
  // selection of step e - 1, in chunk 4e + 1, and entry 0 in the candidates of step 0.
  always_comb begin
    take_d = 1'b0;
    for (int e = 0; e < ORDER - 1; e++) begin
      take_d |= order_d && (walk_llrpe_op_s0.chunk == CHUNK_W'(2 * e + 2));
    end
    for (int e = 0; e < ORDER; e++) begin
      extract_hot_d[e] = order_d && (walk_llrpe_op_s0.chunk == CHUNK_W'(2 * e + 1));
      advance_hot_d[e] = order_d && (e > 0) && (walk_llrpe_op_s0.phase == PH_SEL)
                         && (walk_llrpe_op_s0.step == STEP_W'(e - 1));
    end
    for (int i = 0; i < SIZE; i++) begin
      inside_d[i] = (i < (1 << walk_llrpe_op_s0.stage));
    end
  end

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      order_read_q <= 1'b0;
      take_q <= 1'b0;
      extract_hot_q <= '0;
      advance_hot_q <= '0;
      inside_q <= '0;
    end else if (flush) begin
      read_q <= 1'b0;
      order_read_q <= 1'b0;
      take_q <= 1'b0;
      extract_hot_q <= '0;
      advance_hot_q <= '0;
      inside_q <= '0;
    end else if (decode_load) begin
      read_q <= fast_d && (walk_llrpe_op_s0.phase == PH_READ);
      order_read_q <= order_d && (walk_llrpe_op_s0.phase == PH_READ);
      take_q <= take_d;
      extract_hot_q <= extract_hot_d;
      advance_hot_q <= advance_hot_d;
      inside_q <= inside_d;
    end
  end

  assign read_en = read_q && !crc_llrpe_halt;
  assign sum_en = node_sum && !crc_llrpe_halt;
  assign order_en = order_read_q && !crc_llrpe_halt;
  assign extract_en = (|extract_hot_q) && !crc_llrpe_halt;
  assign take_en = take_q && !crc_llrpe_halt;

  // Qualify the path enables with the list size of the job
  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      copy_order[l] = order_en && core_path_used[l];
      copy_extract[l] = extract_en && core_path_used[l];
      copy_take[l] = take_en && core_path_used[l];
      slot_read[l] = read_en && core_path_used[l];
      slot_sum[l] = sum_en && core_path_used[l];
      slot_first[l] = extract_en && extract_hot_q[0] && core_path_used[l];
      slot_select[l] = select_apply && core_path_used[l];
    end
  end

  // Find the least reliable untaken position of every copy
  for (genvar c = 0; c < LIST_MAX; c++) begin : g_copy
    logic [SIZE-1:0][FAST_REL_W-1:0] mag;
    logic [PAIRS-1:0] swap;
    logic [PAIRS-1:0][FAST_REL_W-1:0] head_mag;
    logic [PAIRS-1:0] head_valid;
    logic [PAIRS-1:0][PAIRS-1:0] lower_first;
    logic [PAIRS-1:0] winner_hot;

    // Positions are kept in sorted pairs, and a pair count tells how many of a pair are taken
    logic [PAIRS-1:0][FAST_REL_W-1:0] low_mag_q;
    logic [PAIRS-1:0][FAST_REL_W-1:0] high_mag_q;
    logic [PAIRS-1:0] swap_q;
    logic [PAIRS-1:0][1:0] taken_q;
    entry_t order_q [1:ORDER-1];
    logic [PAIRS-1:0] winner_hot_q;

    // Take the magnitudes and order each pair, the lower position first on a tie
    always_comb begin
      for (int i = 0; i < SIZE; i++) begin
        mag[i] = node_alpha[c][i][LLR_W-1] ? FAST_REL_W'(-node_alpha[c][i])
                                           : node_alpha[c][i][FAST_REL_W-1:0];
      end
      for (int j = 0; j < PAIRS; j++) swap[j] = (mag[2*j+1] < mag[2*j]);
    end

    // Compare the head entries of every two pairs at once, so that no comparison waits for
    // another. A pair wins when no untaken pair comes before it, and the lower pair holds the
    // lower position on a tie.
    always_comb begin
      for (int j = 0; j < PAIRS; j++) begin
        head_valid[j] = !taken_q[j][1];
        head_mag[j] = taken_q[j][0] ? high_mag_q[j] : low_mag_q[j];
      end
      lower_first = '0;
      for (int k = 0; k < PAIRS; k++) begin
        for (int j = k + 1; j < PAIRS; j++) lower_first[k][j] = (head_mag[k] <= head_mag[j]);
      end
      for (int j = 0; j < PAIRS; j++) begin
        winner_hot[j] = head_valid[j];
        for (int k = 0; k < PAIRS; k++) begin
          if ((k < j) && head_valid[k] && lower_first[k][j]) winner_hot[j] = 1'b0;
          if ((k > j) && head_valid[k] && !lower_first[j][k]) winner_hot[j] = 1'b0;
        end
      end
    end

    // Read the winning entry out of its pair
    always_comb begin
      winner[c] = '0;
      winner[c].valid = |head_valid;
      for (int j = 0; j < PAIRS; j++) begin
        if (winner_hot[j]) begin
          winner[c].mag |= head_mag[j];
          winner[c].pos |= FAST_POS_W'(2 * j) | FAST_POS_W'(swap_q[j] ^ taken_q[j][0]);
        end
      end
    end

    // Pick the entry that the next step of any slot on this copy reads
    always_comb begin
      order_next[c] = '0;
      for (int t = 1; t < ORDER; t++) begin
        if (advance_hot_q[t]) order_next[c] |= order_q[t];
      end
    end

    // Latch the sorted pairs at the read, then extract an order entry and mark it taken in
    // turns. A pair outside the node counts as taken.
    always_ff @(posedge clk_path[c]) begin
      if (copy_order[c]) begin
        for (int j = 0; j < PAIRS; j++) begin
          low_mag_q[j] <= swap[j] ? mag[2*j+1] : mag[2*j];
          high_mag_q[j] <= swap[j] ? mag[2*j] : mag[2*j+1];
          swap_q[j] <= swap[j];
          taken_q[j] <= inside_q[2*j] ? 2'd0 : 2'd2;
        end
      end else if (copy_take[c]) begin
        for (int j = 0; j < PAIRS; j++) begin
          if (winner_hot_q[j]) taken_q[j] <= taken_q[j] + 2'd1;
        end
      end
    end

    always_ff @(posedge clk_path[c]) begin
      if (copy_extract[c]) winner_hot_q <= winner_hot;
      for (int t = 1; t < ORDER; t++) begin
        if (copy_extract[c] && extract_hot_q[t]) order_q[t] <= winner[c];
      end
    end
  end

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_slot
    logic [SIZE-1:0] hard;
    logic [SIZE-1:0][FAST_REL_W-1:0] neg_term;
    logic [SIZE-1:0][FAST_REL_W-1:0] pos_term;
    logic [PM_W-1:0] sum_pos;
    logic [SUM_W-1:0] total;
    logic [PM_W-1:0] pen0;
    logic [LIST_MAX-1:0] parent_source;
    logic [SIZE-1:0] parent_hard;
    logic [PM_W-1:0] parent_pen0;
    logic [PM_W-1:0] parent_pen1;
    entry_t parent_rel;
    entry_t parent_rel0;
    logic [LIST_MAX-1:0] own_source_q;
    logic [SIZE-1:0] own_hard_q;
    logic [PM_W-1:0] own_pen0_q;
    logic [PM_W-1:0] own_pen1_q;
    entry_t own_rel_q;
    entry_t own_rel0_q;

    // Sum the magnitudes of each sign, P0 on top of the Rate-0 sum so far. A negative value adds
    // its inverse and a one, which keeps the negation off the adder tree. Every term is added
    // unconditionally so that each sum forms one tree, and 32 magnitudes of at most 127 cannot
    // reach the limit.
    always_comb begin
      for (int i = 0; i < SIZE; i++) begin
        hard[i] = node_alpha[l][i][LLR_W-1];
        neg_term[i] = hard[i] ? ~node_alpha[l][i][FAST_REL_W-1:0] : '0;
        pos_term[i] = hard[i] ? '0 : node_alpha[l][i][FAST_REL_W-1:0];
      end
      total = node_sum_first ? '0 : SUM_W'(pen0_q[l]);
      sum_pos = '0;
      for (int i = 0; i < SIZE; i++) begin
        total = total + SUM_W'(neg_term[i]) + SUM_W'(hard[i]);
        sum_pos = sum_pos + PM_W'(pos_term[i]);
      end
    end

    assign pen0 = total[PM_W] ? PM_W'(PM_MAX) : total[PM_W-1:0];

    // Take the parent's state at a selection
    always_comb begin
      parent_source = '0;
      parent_hard = '0;
      parent_pen0 = '0;
      parent_pen1 = '0;
      parent_rel = '0;
      parent_rel0 = '0;
      for (int p = 0; p < LIST_MAX; p++) begin
        if (sort_core_parent_hot[l][p]) begin
          parent_source |= source_hot_q[p];
          parent_hard |= hard_q[p];
          parent_pen0 |= pen0_q[p];
          parent_pen1 |= pen1_q[p];
          parent_rel |= rel_source[p];
          parent_rel0 |= rel0_q[p];
        end
      end
    end

    // Name the next order entry of this slot's operands, or keep the current one
    always_comb begin
      rel_source[l] = rel_q[l];
      if (|advance_hot_q) begin
        rel_source[l] = '0;
        for (int c = 0; c < LIST_MAX; c++) begin
          if (source_hot_q[l][c]) rel_source[l] |= order_next[c];
        end
      end
    end

    always_ff @(posedge clk_path[l] or negedge rst_n) begin
      if (!rst_n) begin
        own_source_q <= LIST_MAX'(1) << l;
      end else if (flush) begin
        own_source_q <= LIST_MAX'(1) << l;
      end else if (copy_order[l]) begin
        own_source_q <= LIST_MAX'(1) << l;
      end else if (slot_select[l]) begin
        own_source_q <= parent_source;
      end
    end

    always_ff @(posedge clk_path[l]) begin
      if (slot_read[l]) begin
        own_hard_q <= hard;
      end else if (slot_select[l]) begin
        own_hard_q <= parent_hard;
      end
    end

    // No F or G comes with a selection, so a sum never meets one
    always_ff @(posedge clk_path[l]) begin
      if (slot_sum[l]) begin
        own_pen0_q <= pen0;
        own_pen1_q <= sum_pos;
      end else if (slot_select[l]) begin
        own_pen0_q <= parent_pen0;
        own_pen1_q <= parent_pen1;
      end
    end

    // Entry 0 comes in the wait chunk, before any selection of the node
    always_ff @(posedge clk_path[l]) begin
      if (slot_first[l]) begin
        own_rel_q <= winner[l];
        own_rel0_q <= winner[l];
      end else if (slot_select[l]) begin
        own_rel_q <= parent_rel;
        own_rel0_q <= parent_rel0;
      end
    end

    assign source_hot_q[l] = own_source_q;
    assign hard_q[l] = own_hard_q;
    assign pen0_q[l] = own_pen0_q;
    assign pen1_q[l] = own_pen1_q;
    assign rel_q[l] = own_rel_q;
    assign rel0_q[l] = own_rel0_q;

    assign llrpe_core_node_hard[l] = hard_q[l];
    assign llrpe_sort_node_pen0[l] = pen0_q[l];
    assign llrpe_sort_node_pen1[l] = pen1_q[l];
    assign llrpe_sort_rel_mag[l] = rel_q[l].mag;
    assign llrpe_sort_rel_pos[l] = rel_q[l].pos;
    assign llrpe_sort_rel0_mag[l] = rel0_q[l].mag;
    assign llrpe_sort_rel0_pos[l] = rel0_q[l].pos;
  end

endmodule : tk_llrpe_node
