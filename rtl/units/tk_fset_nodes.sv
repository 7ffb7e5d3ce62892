// Frozen-set node classes and decode length

module tk_fset_nodes
  import tk_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             flush,
    input  logic                             start,
    input  logic                             stop,
    input  logic [          3:0]             code_log,
    input  logic [ CODE_MAX-1:0]             frozen,
    input  logic [    K_MAX-1:0]             crc_order,
    output logic                             done,
    output logic [ CODE_MAX-1:0]             crc_map,
    output logic [ CODE_MAX-1:0]             rate0_map,
    output logic [ CODE_MAX-1:0][       1:0] class_map,
    output logic [LIST_LOGS-1:0][COST_W-1:0] cycles
);

  localparam int unsigned SLICE = FAST_SIZE_MAX;
  localparam int unsigned SLICE_LOG = FAST_STAGE_MAX;
  localparam int unsigned SLICES = CODE_MAX / SLICE;
  localparam int unsigned SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam int unsigned PREFIX_W = SLICE_LOG;
  localparam int unsigned COUNT_W = SLICE_LOG + 1;
  localparam int unsigned SHIFT_W = K_MAX + SLICE;
  localparam int unsigned NODES = SLICE - 1;
  localparam int unsigned NODE_COST_W = 8;
  localparam int unsigned MID_STAGE = 3;
  localparam int unsigned MID_NODES = SLICE >> MID_STAGE;
  localparam int unsigned HALF_SLICES = (SLICES > 1) ? SLICES / 2 : 1;
  localparam int unsigned HIGH_NODES = MID_NODES - 1;

  // Cost class of a node taken whole
  typedef enum logic [2:0] {
    NODE_SPLIT,
    NODE_RATE0,
    NODE_REP,
    NODE_RATE1,
    NODE_RATE1_CRC,
    NODE_SPC
  } node_e;

  // Node j of stage s of a slice sits at index 2^(5-s) - 1 + j
  function automatic int unsigned node_index(input int unsigned stage, input int unsigned node);
    return (SLICE >> stage) - 1 + node;
  endfunction

  // Offset of stage s in the Rate-0 map and the class fields
  function automatic int unsigned node_offset(input int unsigned stage);
    return CODE_MAX - ((2 * CODE_MAX) >> stage);
  endfunction

  // Length of a fast-node operation at a stage of at most 5
  function automatic logic [NODE_COST_W-1:0] fast_cost(input node_e kind, input int unsigned stage,
                                                       input int unsigned list_log);
    int unsigned list_size;
    int unsigned size;
    int unsigned steps;
    list_size = 1 << list_log;
    size = 1 << stage;
    steps = 0;
    case (kind)
      NODE_RATE0: return NODE_COST_W'(2);
      NODE_REP: return NODE_COST_W'(COST_REP);
      NODE_RATE1: steps = (list_size - 1 < size) ? list_size - 1 : size;
      NODE_SPC: steps = (list_size < size) ? list_size : size;
      default: steps = 0;
    endcase
    return NODE_COST_W'(COST_NODE_BASE + COST_STEP * steps);
  endfunction

  // Issue
  logic                                                      issue_q;
  logic  [    SLICE_W-1:0]                                   slice_q;
  logic  [    SLICE_W-1:0]                                   last_slice_q;
  logic  [            3:0]                                   code_log_q;
  logic                                                      clear_q;

  // Prefix count, stage b
  logic                                                      valid_b;
  logic  [    SLICE_W-1:0]                                   slice_b;
  logic  [      SLICE-1:0]                                   info_b;
  logic  [     SLICES-1:0]                                   write_c;

  // CRC expansion, stage c
  logic                                                      valid_c;
  logic  [    SLICE_W-1:0]                                   slice_c;
  logic  [      SLICE-1:0]                                   info_c;
  logic  [      SLICE-1:0][   PREFIX_W-1:0]                  prefix_c;
  logic  [    COUNT_W-1:0]                                   count_c;
  logic  [    SHIFT_W-1:0]                                   crc_shift_q;
  logic  [      SLICE-1:0]                                   crc_window;
  logic  [     SLICES-1:0]                                   write_d;

  // Classification, stage d
  logic                                                      valid_d;
  logic  [    SLICE_W-1:0]                                   slice_d;
  logic  [      SLICE-1:0]                                   info_d;
  logic  [      SLICE-1:0]                                   crc_d;

  // Lower costs, stage e
  logic                                                      valid_e;
  logic  [    SLICE_W-1:0]                                   slice_e;
  logic  [      SLICE-1:0]                                   info_e;
  node_e [      NODES-1:0]                                   kind_e;

  // Upper costs of the slice, stage f
  logic                                                      valid_f;
  logic  [    SLICE_W-1:0]                                   slice_f;
  logic                                                      root_rate0_f;
  logic  [  MID_NODES-1:0][  LIST_LOGS-1:0][NODE_COST_W-1:0] cost_f;
  logic  [ HIGH_NODES-1:0]                                   high_split_f;
  logic  [ HIGH_NODES-1:0][  LIST_LOGS-1:0][NODE_COST_W-1:0] high_cost_f;

  // Stages above a slice
  logic                                                      upper_q;
  logic  [            3:0]                                   level_q;
  logic  [            3:0]                                   level_next;
  logic  [     COST_W-1:0]                                   level_split_cost_d;
  logic  [     COST_W-1:0]                                   level_rate0_cost_d;
  logic  [     COST_W-1:0]                                   level_split_cost_q;
  logic  [     COST_W-1:0]                                   level_rate0_cost_q;
  logic                                                      level_below_root_q;
  logic                                                      total_q;
  logic                                                      done_q;
  logic  [     SLICES-1:0]                                   slice_frozen_q;
  logic  [     SLICES-1:0][  LIST_LOGS-1:0][     COST_W-1:0] slice_cost_q;

  logic  [      SLICE-1:0]                                   info_s0;
  logic  [      SLICE-1:0][   PREFIX_W-1:0]                  prefix_s1;
  logic  [    COUNT_W-1:0]                                   count_s1;
  logic  [      SLICE-1:0]                                   crc_s2;
  node_e [      NODES-1:0]                                   kind_s3;
  logic  [      NODES-1:0]                                   rate0_s3;
  logic  [      NODES-1:0][            1:0]                  class_s3;
  logic  [  MID_NODES-1:0][  LIST_LOGS-1:0][NODE_COST_W-1:0] cost_s4;
  logic  [ HIGH_NODES-1:0]                                   high_split_s4;
  logic  [ HIGH_NODES-1:0][  LIST_LOGS-1:0][NODE_COST_W-1:0] high_cost_s4;
  logic  [  LIST_LOGS-1:0][NODE_COST_W-1:0]                  cost_s5;
  logic  [HALF_SLICES-1:0]                                   upper_frozen_s6;
  logic  [HALF_SLICES-1:0][  LIST_LOGS-1:0][     COST_W-1:0] upper_cost_s6;
  logic                                                      last_issue;

  // Issue one slice of 32 leaves per cycle
  assign last_issue = issue_q && slice_q == last_slice_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      slice_q <= '0;
      last_slice_q <= '0;
      code_log_q <= 4'(CODE_LOG_MIN);
    end else if (flush || stop) begin
      issue_q <= 1'b0;
      slice_q <= '0;
    end else if (start) begin
      issue_q <= 1'b1;
      slice_q <= '0;
      last_slice_q <= SLICE_W'((1 << (code_log - 4'(SLICE_LOG))) - 1);
      code_log_q <= code_log;
    end else if (issue_q) begin
      slice_q <= slice_q + 1'b1;
      if (last_issue) begin
        issue_q <= 1'b0;
      end
    end
  end

  assign info_s0 = ~frozen[slice_q*SLICE+:SLICE];

  // Count the information leaves ahead of each leaf
  // A log-depth scan keeps the 32-leaf count inside one cycle.
  always_comb begin
    logic [SLICE-1:0][COUNT_W-1:0] sums;
    logic [SLICE-1:0][COUNT_W-1:0] next;
    for (int unsigned leaf = 0; leaf < SLICE; leaf++) begin
      sums[leaf] = COUNT_W'(info_b[leaf]);
    end
    for (int unsigned span = 1; span < SLICE; span = span * 2) begin
      next = sums;
      for (int unsigned leaf = span; leaf < SLICE; leaf++) begin
        next[leaf] = sums[leaf] + sums[leaf-span];
      end
      sums = next;
    end
    prefix_s1[0] = '0;
    for (int unsigned leaf = 1; leaf < SLICE; leaf++) begin
      prefix_s1[leaf] = PREFIX_W'(sums[leaf-1]);
    end
    count_s1 = sums[SLICE-1];
  end

  // Give each information leaf its bit of the CRC order
  assign crc_window = crc_shift_q[SLICE-1:0];

  always_comb begin
    for (int unsigned leaf = 0; leaf < SLICE; leaf++) begin
      crc_s2[leaf] = info_c[leaf] && crc_window[prefix_c[leaf]];
    end
  end

  // Classify every node of the slice from its leaves up
  always_comb begin
    logic        [2*SLICE-2:0] all_frozen;
    logic        [2*SLICE-2:0] all_info;
    logic        [2*SLICE-2:0] last_only;
    logic        [2*SLICE-2:0] first_frozen;
    logic        [2*SLICE-2:0] has_crc;
    logic        [2*SLICE-2:0] has_payload;
    int unsigned               stage_base;
    int unsigned               child_base;

    // Leaves sit above the 31 nodes
    for (int unsigned leaf = 0; leaf < SLICE; leaf++) begin
      all_frozen[NODES+leaf] = !info_d[leaf];
      all_info[NODES+leaf] = info_d[leaf];
      last_only[NODES+leaf] = info_d[leaf];
      first_frozen[NODES+leaf] = 1'b0;
      has_crc[NODES+leaf] = crc_d[leaf];
      has_payload[NODES+leaf] = info_d[leaf] && !crc_d[leaf];
    end

    for (int unsigned node = 0; node < NODES; node++) begin
      kind_s3[node]  = NODE_SPLIT;
      rate0_s3[node] = 1'b0;
      class_s3[node] = FAST_NONE;
    end

    for (int unsigned stage = 1; stage <= SLICE_LOG; stage++) begin
      stage_base = node_index(stage, 0);
      child_base = node_index(stage - 1, 0);
      for (int unsigned node = 0; node < (SLICE >> stage); node++) begin
        logic        left_frozen;
        logic        mixed;
        logic        fast;
        int unsigned here;
        int unsigned left;
        here = stage_base + node;
        left = child_base + 2 * node;
        left_frozen = all_frozen[left];
        all_frozen[here] = all_frozen[left] && all_frozen[left+1];
        all_info[here] = all_info[left] && all_info[left+1];
        last_only[here] = left_frozen && last_only[left+1];
        first_frozen[here] = ((stage == 1) ? left_frozen : first_frozen[left]) && all_info[left+1];
        has_crc[here] = has_crc[left] || has_crc[left+1];
        has_payload[here] = has_payload[left] || has_payload[left+1];
        mixed = has_crc[here] && has_payload[here];
        fast = (stage < SLICE_LOG) || (code_log_q > 4'(SLICE_LOG));

        // Take the first class that applies
        if (fast && all_frozen[here]) begin
          kind_s3[here]  = NODE_RATE0;
          rate0_s3[here] = 1'b1;
        end else if (fast && !mixed && last_only[here]) begin
          kind_s3[here]  = NODE_REP;
          class_s3[here] = FAST_REP;
        end else if (fast && !mixed && all_info[here]) begin
          kind_s3[here]  = has_crc[here] ? NODE_RATE1_CRC : NODE_RATE1;
          class_s3[here] = FAST_RATE1;
        end else if (fast && stage >= 2 && first_frozen[here] && !has_crc[here]) begin
          kind_s3[here]  = NODE_SPC;
          class_s3[here] = FAST_SPC;
        end
      end
    end
  end

  // Sum stages 1 to 3 of the slice for every list size
  always_comb begin
    logic [2*SLICE-2:0][LIST_LOGS-1:0][NODE_COST_W-1:0] cost;
    for (int unsigned leaf = 0; leaf < SLICE; leaf++) begin
      for (int unsigned list_log = 0; list_log < LIST_LOGS; list_log++) begin
        cost[NODES+leaf][list_log] = info_e[leaf] ? NODE_COST_W'(COST_LEAF_INFO)
                                                  : NODE_COST_W'(COST_LEAF_FROZEN);
      end
    end
    for (int unsigned node = 0; node < NODES; node++) begin
      if (node < node_index(MID_STAGE, 0)) begin
        cost[node] = '0;
      end
    end
    for (int unsigned stage = 1; stage <= MID_STAGE; stage++) begin
      for (int unsigned node = 0; node < (SLICE >> stage); node++) begin
        int unsigned here;
        int unsigned left;
        here = node_index(stage, node);
        left = node_index(stage - 1, 2 * node);
        for (int unsigned list_log = 0; list_log < LIST_LOGS; list_log++) begin
          if (kind_e[here] == NODE_SPLIT) begin
            cost[here][list_log] = NODE_COST_W'(2 * cost_fg(stage) + COST_COMBINE) +
                cost[left][list_log] + cost[left+1][list_log];
          end else begin
            cost[here][list_log] = fast_cost(kind_e[here], stage, list_log);
          end
        end
      end
    end
    for (int unsigned node = 0; node < MID_NODES; node++) begin
      cost_s4[node] = cost[node_index(MID_STAGE, node)];
    end
  end

  // Decode the nodes of stages 4 and 5 a stage early
  always_comb begin
    for (int unsigned stage = MID_STAGE + 1; stage <= SLICE_LOG; stage++) begin
      for (int unsigned node = 0; node < (SLICE >> stage); node++) begin
        int unsigned here;
        here = node_index(stage, node);
        high_split_s4[here] = kind_e[here] == NODE_SPLIT;
        for (int unsigned list_log = 0; list_log < LIST_LOGS; list_log++) begin
          high_cost_s4[here][list_log] = fast_cost(kind_e[here], stage, list_log);
        end
      end
    end
  end

  // Sum stages 4 and 5, the top of the slice being the root when n is 5
  always_comb begin
    logic [2*MID_NODES-2:0][LIST_LOGS-1:0][NODE_COST_W-1:0] cost;
    logic root;
    root = code_log_q == 4'(SLICE_LOG);
    for (int unsigned node = 0; node < MID_NODES; node++) begin
      cost[MID_NODES-1+node] = cost_f[node];
    end
    for (int unsigned stage = MID_STAGE + 1; stage <= SLICE_LOG; stage++) begin
      for (int unsigned node = 0; node < (SLICE >> stage); node++) begin
        int unsigned here;
        int unsigned left;
        here = node_index(stage, node);
        left = node_index(stage - 1, 2 * node);
        for (int unsigned list_log = 0; list_log < LIST_LOGS; list_log++) begin
          if (high_split_f[here]) begin
            cost[here][list_log] = NODE_COST_W'(2 * cost_fg(stage)) +
                NODE_COST_W'((stage == SLICE_LOG && root) ? 0 : COST_COMBINE) +
                cost[left][list_log] + cost[left+1][list_log];
          end else begin
            cost[here][list_log] = high_cost_f[here][list_log];
          end
        end
      end
    end
    cost_s5 = cost[0];
  end

  // Pipeline valids
  // The map writes of stages c and d take a strobe per slice, decoded a stage
  // early, because each strobe drives a whole slice of map bits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b <= 1'b0;
      valid_c <= 1'b0;
      valid_d <= 1'b0;
      valid_e <= 1'b0;
      valid_f <= 1'b0;
      write_c <= '0;
      write_d <= '0;
    end else if (flush || stop || start) begin
      valid_b <= 1'b0;
      valid_c <= 1'b0;
      valid_d <= 1'b0;
      valid_e <= 1'b0;
      valid_f <= 1'b0;
      write_c <= '0;
      write_d <= '0;
    end else begin
      valid_b <= issue_q;
      valid_c <= valid_b;
      valid_d <= valid_c;
      valid_e <= valid_d;
      valid_f <= valid_e;
      for (int unsigned slice = 0; slice < SLICES; slice++) begin
        write_c[slice] <= valid_b && slice_b == SLICE_W'(slice);
      end
      write_d <= write_c;
    end
  end

  // Pipeline data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_b <= '0;
      info_b <= '0;
      slice_c <= '0;
      info_c <= '0;
      prefix_c <= '0;
      count_c <= '0;
      slice_d <= '0;
      info_d <= '0;
      crc_d <= '0;
      slice_e <= '0;
      info_e <= '0;
      slice_f <= '0;
      root_rate0_f <= 1'b0;
      cost_f <= '0;
      high_split_f <= '0;
      high_cost_f <= '0;
      for (int unsigned node = 0; node < NODES; node++) begin
        kind_e[node] <= NODE_SPLIT;
      end
    end else begin
      if (issue_q) begin
        slice_b <= slice_q;
        info_b  <= info_s0;
      end
      if (valid_b) begin
        slice_c  <= slice_b;
        info_c   <= info_b;
        prefix_c <= prefix_s1;
        count_c  <= count_s1;
      end
      if (valid_c) begin
        slice_d <= slice_c;
        info_d  <= info_c;
        crc_d   <= crc_s2;
      end
      if (valid_d) begin
        slice_e <= slice_d;
        info_e  <= info_d;
        kind_e  <= kind_s3;
      end
      if (valid_e) begin
        slice_f <= slice_e;
        root_rate0_f <= kind_e[0] == NODE_RATE0;
        cost_f <= cost_s4;
        high_split_f <= high_split_s4;
        high_cost_f <= high_cost_s4;
      end
    end
  end

  // Shift the CRC order past the information leaves of each slice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_shift_q <= '0;
    end else if (start) begin
      crc_shift_q <= SHIFT_W'(crc_order);
    end else if (valid_c) begin
      crc_shift_q <= crc_shift_q >> count_c;
    end
  end

  // Clear the maps a cycle after the start
  // The clear has a register of its own because it drives every map bit. The
  // maps are read only once a pass is done, and the first write of a pass
  // comes three cycles after its start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= start;
    end
  end

  // Write the maps of each slice
  // The maps are cleared for every pass, so that nodes beyond N read as 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_map   <= '0;
      rate0_map <= '0;
      class_map <= '0;
    end else if (clear_q) begin
      crc_map   <= '0;
      rate0_map <= '0;
      class_map <= '0;
    end else begin
      for (int unsigned slice = 0; slice < SLICES; slice++) begin
        if (write_c[slice]) begin
          crc_map[slice*SLICE+:SLICE] <= crc_s2;
        end
        if (write_d[slice]) begin
          for (int unsigned stage = 1; stage <= SLICE_LOG; stage++) begin
            for (int unsigned node = 0; node < (SLICE >> stage); node++) begin
              int unsigned field;
              field = node_offset(stage) + slice * (SLICE >> stage) + node;
              if (field < CODE_MAX) begin
                rate0_map[field] <= rate0_s3[node_index(stage, node)];
                class_map[field] <= class_s3[node_index(stage, node)];
              end
            end
          end
        end
      end
      if (upper_q) begin
        for (int unsigned stage = SLICE_LOG + 1; stage < CODE_LOG_MAX; stage++) begin
          for (int unsigned node = 0; node < (CODE_MAX >> stage); node++) begin
            if (level_q == 4'(stage) && level_q < code_log_q
                && node < (1 << (int'(code_log_q) - stage))) begin
              rate0_map[node_offset(stage)+node] <= upper_frozen_s6[node];
            end
          end
        end
      end
    end
  end

  // Combine pairs of nodes above the slices, one stage per cycle
  always_comb begin
    for (int unsigned node = 0; node < HALF_SLICES; node++) begin
      int unsigned left;
      int unsigned right;
      left = (SLICES > 1) ? 2 * node : 0;
      right = (SLICES > 1) ? left + 1 : left;
      upper_frozen_s6[node] = slice_frozen_q[left] && slice_frozen_q[right];
      for (int unsigned list_log = 0; list_log < LIST_LOGS; list_log++) begin
        if (upper_frozen_s6[node] && level_below_root_q) begin
          upper_cost_s6[node][list_log] = level_rate0_cost_q;
        end else begin
          upper_cost_s6[node][list_log] = slice_cost_q[left][list_log]
                                          + slice_cost_q[right][list_log] + level_split_cost_q;
        end
      end
    end
  end

  // Look up the costs of the next stage a cycle ahead
  always_comb begin
    level_next = (upper_q) ? level_q + 4'd1 : 4'(SLICE_LOG + 1);
    level_split_cost_d = '0;
    level_rate0_cost_d = '0;
    for (int unsigned stage = SLICE_LOG + 1; stage <= CODE_LOG_MAX; stage++) begin
      if (level_next == 4'(stage)) begin
        level_rate0_cost_d = COST_W'((1 << (stage - SLICE_LOG)) + 1);
        level_split_cost_d = COST_W'(2 * cost_fg(stage));
        if (4'(stage) < code_log_q) begin
          level_split_cost_d = level_split_cost_d + COST_W'(COST_COMBINE);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_split_cost_q <= '0;
      level_rate0_cost_q <= '0;
      level_below_root_q <= 1'b0;
    end else begin
      level_split_cost_q <= level_split_cost_d;
      level_rate0_cost_q <= level_rate0_cost_d;
      level_below_root_q <= level_next < code_log_q;
    end
  end

  // Reduce the slice results to the root
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_q <= 1'b0;
      level_q <= 4'(SLICE_LOG);
      total_q <= 1'b0;
    end else if (flush || stop || start) begin
      upper_q <= 1'b0;
      level_q <= 4'(SLICE_LOG);
      total_q <= 1'b0;
    end else begin
      total_q <= 1'b0;
      if (valid_f && slice_f == last_slice_q) begin
        upper_q <= code_log_q > 4'(SLICE_LOG);
        total_q <= code_log_q == 4'(SLICE_LOG);
        level_q <= 4'(SLICE_LOG + 1);
      end
      if (upper_q) begin
        level_q <= level_q + 4'd1;
        if (level_q == code_log_q) begin
          upper_q <= 1'b0;
          total_q <= 1'b1;
        end
      end
    end
  end

  // Collect slice results, then combine them in place
  // These data registers ignore flush and stop, so that the flush input
  // does not reach their enables. A stopped pass leaves nothing that a new
  // pass reads before it writes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_frozen_q <= '0;
      slice_cost_q   <= '0;
    end else if (valid_f) begin
      slice_frozen_q[slice_f] <= root_rate0_f;
      for (int unsigned list_log = 0; list_log < LIST_LOGS; list_log++) begin
        slice_cost_q[slice_f][list_log] <= COST_W'(cost_s5[list_log]);
      end
    end else if (upper_q) begin
      slice_frozen_q[HALF_SLICES-1:0] <= upper_frozen_s6;
      slice_cost_q[HALF_SLICES-1:0]   <= upper_cost_s6;
    end
  end

  // Add the fixed overhead to the root
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (flush || stop || start) begin
      done_q <= 1'b0;
    end else if (total_q) begin
      done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles <= '0;
    end else if (total_q) begin
      for (int unsigned list_log = 0; list_log < LIST_LOGS; list_log++) begin
        cycles[list_log] <= slice_cost_q[0][list_log] + COST_W'(COST_OVERHEAD);
      end
    end
  end

  assign done = done_q;

endmodule : tk_fset_nodes
