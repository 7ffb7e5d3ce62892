// Frozen-set construction engine

module tk_fset_walk
  import tk_pkg::*;
  import tk_tables_pkg::*;
#(
    parameter int unsigned WORD_W       = 64,
    parameter int unsigned WORD_INDEX_W = SET_ADDR_W,
    parameter int unsigned LOG_W        = 4
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       flush,
    input  logic                                       start,
    input  logic                                       stop,
    input  tk_set_key_t                                key,
    output logic                                       header_valid,
    output logic        [       LOG_W-1:0]             header_code_log,
    output tk_rm_e                                     header_rm,
    output logic        [   LIST_LOGS-1:0][COST_W-1:0] header_cycles,
    output logic                                       image_valid,
    input  logic        [WORD_INDEX_W-1:0]             word_index,
    output logic        [      WORD_W-1:0]             word
);

  localparam int unsigned STEP_LANES = 8;
  localparam int unsigned LANE_W = $clog2(STEP_LANES);
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned ROWS = TK_RELIABILITY_N / STEP_LANES;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned POS_W = $clog2(TK_RELIABILITY_N);
  localparam int unsigned BIT_W = CODE_LOG_MAX;
  localparam int unsigned BLOCK_W = $clog2(TK_SUBBLOCK_PATTERN_N);
  localparam int unsigned LOW_W = CODE_LOG_MAX - BLOCK_W;
  localparam int unsigned SHIFT_W = $clog2(LOW_W + 1);
  localparam int unsigned CUT_W = N_W;
  localparam int unsigned WIDE_W = 16;
  localparam int unsigned MAP_WORDS = SET_MAP_WORDS;
  localparam int unsigned MARK_WORDS = SET_WORD_CRC - SET_WORD_MARKS;
  localparam int unsigned CLASS_WORDS = SET_WORDS - SET_WORD_CLASS;
  localparam int unsigned CRC_BITS = CRC_W;
  localparam int unsigned LIST_LOG_MAX = LIST_LOGS - 1;

  // Walk tables
  typedef logic [TK_SUBBLOCK_PATTERN_N-1:0][BLOCK_W-1:0] inverse_t;

  function automatic inverse_t invert_subblock();
    inverse_t inverse;
    inverse = '0;
    for (int unsigned block = 0; block < TK_SUBBLOCK_PATTERN_N; block++) begin
      inverse[TK_SUBBLOCK_PATTERN[block]] = BLOCK_W'(block);
    end
    return inverse;
  endfunction

  function automatic logic [LOG_W-1:0] bit_length(input logic [E_W-1:0] value);
    logic [LOG_W-1:0] length;
    length = '0;
    for (int unsigned index = 0; index < E_W; index++) begin
      if (value[index]) begin
        length = LOG_W'(index + 1);
      end
    end
    return length;
  endfunction

  localparam inverse_t SUBBLOCK_INVERSE = invert_subblock();

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_SETUP,
    WALK_RUN,
    WALK_NODES,
    WALK_DONE
  } walk_state_e;

  walk_state_e                                  state_q;
  logic           [           1:0]              setup_step_q;
  tk_set_key_t                                  key_q;

  // Code construction
  logic           [     LOG_W-1:0]              e_log_q;
  logic           [     LOG_W-1:0]              k_log_q;
  logic                                         rate_low_q;
  logic                                         rate_puncture_q;
  logic           [     LOG_W-1:0]              code_log_q;
  logic           [   SHIFT_W-1:0]              block_shift_q;
  logic           [     CUT_W-1:0]              code_size_q;
  tk_rm_e                                       rm_q;
  logic           [     CUT_W-1:0]              low_cut_q;
  logic           [     CUT_W-1:0]              high_cut_q;
  logic           [     CUT_W-1:0]              prefreeze_q;

  // Row issue
  logic                                         issue_q;
  logic           [     ROW_W-1:0]              row_q;
  logic           [       K_W-1:0]              remaining_q;

  // Walk pipeline, lane 0 the most reliable entry of a row
  logic                                         valid_w1;
  logic           [STEP_LANES-1:0][  POS_W-1:0] pos_w1;
  logic                                         valid_w2;
  logic           [STEP_LANES-1:0]              in_code_w2;
  logic           [STEP_LANES-1:0]              prefrozen_w2;
  logic           [STEP_LANES-1:0][BLOCK_W-1:0] block_w2;
  logic           [STEP_LANES-1:0][  LOW_W-1:0] low_w2;
  logic           [STEP_LANES-1:0][  BIT_W-1:0] pos_w2;
  logic                                         valid_w3;
  logic           [STEP_LANES-1:0]              usable_w3;
  logic           [STEP_LANES-1:0][  BIT_W-1:0] pos_w3;
  logic                                         valid_w4;
  logic           [STEP_LANES-1:0]              usable_w4;
  logic           [STEP_LANES-1:0][ LANE_W-1:0] prefix_w4;
  logic           [   COUNT_W-1:0]              count_w4;
  logic           [STEP_LANES-1:0][  BIT_W-1:0] pos_w4;
  logic                                         valid_w5;
  logic           [STEP_LANES-1:0]              take_w5;
  logic           [STEP_LANES-1:0][  BIT_W-1:0] pos_w5;
  logic           [  CODE_MAX-1:0]              frozen_q;

  logic                                         marks_start_q;
  logic                                         marks_done;
  logic           [MARK_WORDS-1:0][ WORD_W-1:0] marks;
  logic           [     K_MAX-1:0]              crc_order;

  // Node pass
  logic                                         nodes_ready;
  logic                                         nodes_start_q;
  logic                                         nodes_done;
  logic           [  CODE_MAX-1:0]              crc_map;
  logic           [  CODE_MAX-1:0]              rate0_map;
  logic           [  CODE_MAX-1:0][        1:0] class_map;
  logic           [ LIST_LOGS-1:0][ COST_W-1:0] cycles;

  logic           [     LOG_W-1:0]              n1_s1;
  logic           [     LOG_W-1:0]              n2_s1;
  logic           [     LOG_W-1:0]              code_log_s1;
  logic           [     CUT_W-1:0]              code_size_s2;
  tk_rm_e                                       rm_s2;
  logic           [     CUT_W-1:0]              low_cut_s2;
  logic           [     CUT_W-1:0]              high_cut_s2;
  logic           [     CUT_W-1:0]              prefreeze_s2;
  logic           [STEP_LANES-1:0][  POS_W-1:0] pos_s0;
  logic           [STEP_LANES-1:0]              in_code_s1;
  logic           [STEP_LANES-1:0]              prefrozen_s1;
  logic           [STEP_LANES-1:0][BLOCK_W-1:0] block_s1;
  logic           [STEP_LANES-1:0][  LOW_W-1:0] low_s1;
  logic           [STEP_LANES-1:0]              usable_s2;
  logic           [STEP_LANES-1:0][ LANE_W-1:0] prefix_s3;
  logic           [   COUNT_W-1:0]              count_s3;
  logic           [STEP_LANES-1:0]              take_s4;
  logic           [       K_W-1:0]              remaining_s4;
  logic           [  CODE_MAX-1:0]              taken_s5;
  logic                                         walk_end;
  tk_set_header_t                               header;
  logic           [    WORD_W-1:0]              word_s0;

  // Pick n from the rate rule
  always_comb begin
    logic [WIDE_W-1:0] e_wide;
    logic [WIDE_W-1:0] half_bound;
    logic [ LOG_W-1:0] smallest;
    e_wide = WIDE_W'(key_q.e);
    half_bound = WIDE_W'(9) << e_log_q;
    n1_s1 = ((e_wide << 4) <= half_bound && rate_low_q) ? e_log_q - 1'b1 : e_log_q;
    n2_s1 = k_log_q + LOG_W'(3);
    smallest = (n1_s1 < n2_s1) ? n1_s1 : n2_s1;
    if (smallest > LOG_W'(CODE_LOG_MAX)) begin
      smallest = LOG_W'(CODE_LOG_MAX);
    end
    if (smallest < LOG_W'(CODE_LOG_MIN)) begin
      smallest = LOG_W'(CODE_LOG_MIN);
    end
    code_log_s1 = smallest;
  end

  // Derive the rate-matching mode and removal bounds
  always_comb begin
    logic [WIDE_W-1:0] e_wide;
    logic [WIDE_W-1:0] size_wide;
    logic [ CUT_W-1:0] e_short;
    logic [ CUT_W-1:0] three_quarters;
    logic [ CUT_W-1:0] nine_sixteenths;
    e_wide = WIDE_W'(key_q.e);
    code_size_s2 = code_size_q;
    size_wide = WIDE_W'(code_size_s2);
    e_short = CUT_W'(key_q.e);
    three_quarters = (code_size_s2 >> 1) + (code_size_s2 >> 2);
    nine_sixteenths = (code_size_s2 >> 1) + (code_size_s2 >> 4);
    low_cut_s2 = '0;
    high_cut_s2 = code_size_s2;
    prefreeze_s2 = '0;
    if (e_wide >= size_wide) begin
      rm_s2 = RM_REPEAT;
    end else if (rate_puncture_q) begin
      rm_s2 = RM_PUNCTURE;
      low_cut_s2 = code_size_s2 - e_short;
      if ((e_wide << 2) >= (size_wide << 1) + size_wide) begin
        prefreeze_s2 = three_quarters - (e_short >> 1);
      end else begin
        prefreeze_s2 = nine_sixteenths - (e_short >> 2);
      end
    end else begin
      rm_s2 = RM_SHORTEN;
      high_cut_s2 = e_short;
    end
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
      setup_step_q <= '0;
    end else if (flush || stop) begin
      state_q <= WALK_IDLE;
      setup_step_q <= '0;
    end else if (start) begin
      state_q <= WALK_SETUP;
      setup_step_q <= '0;
    end else begin
      case (state_q)
        WALK_SETUP: begin
          setup_step_q <= setup_step_q + 1'b1;
          if (setup_step_q == 2'd2) begin
            state_q <= WALK_RUN;
          end
        end
        WALK_RUN: begin
          if (nodes_start_q) begin
            state_q <= WALK_NODES;
          end
        end
        WALK_NODES: begin
          if (nodes_done) begin
            state_q <= WALK_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Derive the code one step at a time from the registered key
  // A new start always runs the three steps again, so these registers need no
  // flush.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q <= '0;
      e_log_q <= '0;
      k_log_q <= '0;
      rate_low_q <= 1'b0;
      rate_puncture_q <= 1'b0;
      code_log_q <= '0;
      block_shift_q <= '0;
      code_size_q <= '0;
      rm_q <= RM_REPEAT;
      low_cut_q <= '0;
      high_cut_q <= '0;
      prefreeze_q <= '0;
    end else if (start) begin
      key_q <= key;
    end else if (state_q == WALK_SETUP) begin
      case (setup_step_q)
        2'd0: begin
          e_log_q <= bit_length(key_q.e - 1'b1);
          k_log_q <= bit_length(E_W'(key_q.k) - 1'b1);
          rate_low_q <= ((E_W + 4)'(key_q.k) << 4) < (E_W + 4)'(key_q.e) * 9;
          rate_puncture_q <= ((E_W + 4)'(key_q.k) << 4) <= (E_W + 4)'(key_q.e) * 7;
        end
        2'd1: begin
          code_log_q <= code_log_s1;
          block_shift_q <= SHIFT_W'(code_log_s1 - LOG_W'(CODE_LOG_MIN));

          // Size the code a step early, so that the cuts start from a register
          code_size_q <= CUT_W'(1) << code_log_s1;
        end
        default: begin
          rm_q <= rm_s2;
          low_cut_q <= low_cut_s2;
          high_cut_q <= high_cut_s2;
          prefreeze_q <= prefreeze_s2;
        end
      endcase
    end
  end

  // Issue one table row per cycle from the reliable end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      row_q   <= '0;
    end else if (flush || stop || start) begin
      issue_q <= 1'b0;
      row_q   <= '1;
    end else if (state_q == WALK_SETUP && setup_step_q == 2'd2) begin
      issue_q <= 1'b1;
      row_q   <= '1;
    end else if (issue_q) begin
      row_q <= row_q - 1'b1;
      if (row_q == '0 || remaining_q == '0) begin
        issue_q <= 1'b0;
      end
    end
  end

  // Read eight table entries
  always_comb begin
    for (int unsigned lane = 0; lane < STEP_LANES; lane++) begin
      pos_s0[lane] = TK_RELIABILITY[{row_q, LANE_W'(STEP_LANES-1-lane)}];
    end
  end

  // Split each position into sub-block and offset
  always_comb begin
    for (int unsigned lane = 0; lane < STEP_LANES; lane++) begin
      logic [BLOCK_W-1:0] shifted;
      shifted = BLOCK_W'(pos_w1[lane] >> block_shift_q);
      in_code_s1[lane] = pos_w1[lane] < code_size_q;
      prefrozen_s1[lane] = pos_w1[lane] < prefreeze_q;
      block_s1[lane] = SUBBLOCK_INVERSE[shifted];
      low_s1[lane] = pos_w1[lane][LOW_W-1:0] & ~(LOW_W'('1) << block_shift_q);
    end
  end

  // Rebuild the interleaver input index and drop removed positions
  always_comb begin
    for (int unsigned lane = 0; lane < STEP_LANES; lane++) begin
      logic [CUT_W-1:0] index;
      index = (CUT_W'(block_w2[lane]) << block_shift_q) | CUT_W'(low_w2[lane]);
      usable_s2[lane] = in_code_w2[lane] && !prefrozen_w2[lane]
                        && index >= low_cut_q && index < high_cut_q;
    end
  end

  // Count usable lanes ahead of each lane
  always_comb begin
    logic [COUNT_W-1:0] running;
    running = '0;
    for (int unsigned lane = 0; lane < STEP_LANES; lane++) begin
      prefix_s3[lane] = running[LANE_W-1:0];
      running = running + COUNT_W'(usable_w3[lane]);
    end
    count_s3 = running;
  end

  // Take positions until K are placed
  always_comb begin
    for (int unsigned lane = 0; lane < STEP_LANES; lane++) begin
      take_s4[lane] = usable_w4[lane] && K_W'(prefix_w4[lane]) < remaining_q;
    end
    remaining_s4 = (K_W'(count_w4) >= remaining_q) ? '0 : remaining_q - K_W'(count_w4);
  end

  // Decode the taken positions
  always_comb begin
    taken_s5 = '0;
    for (int unsigned lane = 0; lane < STEP_LANES; lane++) begin
      if (take_w5[lane]) begin
        taken_s5 = taken_s5 | (CODE_MAX'(1) << pos_w5[lane]);
      end
    end
  end

  assign walk_end = state_q == WALK_RUN && !issue_q
                    && !valid_w1 && !valid_w2 && !valid_w3 && !valid_w4 && !valid_w5;

  // Walk pipeline valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_w1 <= 1'b0;
      valid_w2 <= 1'b0;
      valid_w3 <= 1'b0;
      valid_w4 <= 1'b0;
      valid_w5 <= 1'b0;
    end else if (flush || stop || start) begin
      valid_w1 <= 1'b0;
      valid_w2 <= 1'b0;
      valid_w3 <= 1'b0;
      valid_w4 <= 1'b0;
      valid_w5 <= 1'b0;
    end else begin
      valid_w1 <= issue_q;
      valid_w2 <= valid_w1;
      valid_w3 <= valid_w2;
      valid_w4 <= valid_w3;
      valid_w5 <= valid_w4;
    end
  end

  // Walk pipeline data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_w1 <= '0;
      in_code_w2 <= '0;
      prefrozen_w2 <= '0;
      block_w2 <= '0;
      low_w2 <= '0;
      pos_w2 <= '0;
      usable_w3 <= '0;
      pos_w3 <= '0;
      usable_w4 <= '0;
      prefix_w4 <= '0;
      count_w4 <= '0;
      pos_w4 <= '0;
      take_w5 <= '0;
      pos_w5 <= '0;
    end else begin
      if (issue_q) begin
        pos_w1 <= pos_s0;
      end
      if (valid_w1) begin
        in_code_w2 <= in_code_s1;
        prefrozen_w2 <= prefrozen_s1;
        block_w2 <= block_s1;
        low_w2 <= low_s1;
        for (int unsigned lane = 0; lane < STEP_LANES; lane++) begin
          pos_w2[lane] <= pos_w1[lane][BIT_W-1:0];
        end
      end
      if (valid_w2) begin
        usable_w3 <= usable_s2;
        pos_w3 <= pos_w2;
      end
      if (valid_w3) begin
        usable_w4 <= usable_w3;
        prefix_w4 <= prefix_s3;
        count_w4 <= count_s3;
        pos_w4 <= pos_w3;
      end
      if (valid_w4) begin
        take_w5 <= take_s4;
        pos_w5  <= pos_w4;
      end
    end
  end

  // Count down the information positions still to place
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= '0;
    end else if (flush || stop) begin
      remaining_q <= '0;
    end else if (start) begin
      remaining_q <= key.k;
    end else if (valid_w4) begin
      remaining_q <= remaining_s4;
    end
  end

  // Clear the frozen bit of every taken position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_q <= '1;
    end else if (start) begin
      frozen_q <= '1;
    end else if (valid_w5) begin
      frozen_q <= frozen_q & ~taken_s5;
    end
  end

  // Start the marks in the first setup step
  // The start comes from its own register because it clears every mark word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_start_q <= 1'b0;
    end else begin
      marks_start_q <= start && !flush && !stop;
    end
  end

  tk_fset_marks #(
      .WORD_W(WORD_W),
      .MARK_WORDS(MARK_WORDS)
  ) u_marks (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(marks_start_q),
      .stop(stop),
      .bcast(key_q.bcast),
      .k(key_q.k),
      .done(marks_done),
      .marks(marks),
      .crc_order(crc_order)
  );

  // Classify the nodes once the frozen map and the CRC order are final
  // Start the node pass from a register, because its start clears every map
  assign nodes_ready = state_q == WALK_RUN && walk_end && marks_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nodes_start_q <= 1'b0;
    end else if (flush || stop || start) begin
      nodes_start_q <= 1'b0;
    end else begin
      nodes_start_q <= nodes_ready && !nodes_start_q;
    end
  end

  tk_fset_nodes u_nodes (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(nodes_start_q),
      .stop(stop || start),
      .code_log(code_log_q),
      .frozen(frozen_q),
      .crc_order(crc_order),
      .done(nodes_done),
      .crc_map(crc_map),
      .rate0_map(rate0_map),
      .class_map(class_map),
      .cycles(cycles)
  );

  // Assemble the header
  always_comb begin
    header = '0;
    header.predicted = cycles[LIST_LOG_MAX];
    header.bcast = key_q.bcast;
    header.rm_mode = rm_q;
    header.code_log = code_log_q;
    header.k = key_q.k;
    header.a_prime = key_q.k - K_W'(CRC_BITS);
    header.e = key_q.e;
  end

  // Select one image word
  always_comb begin
    word_s0 = '0;
    if (word_index == WORD_INDEX_W'(SET_WORD_HEADER)) begin
      word_s0 = WORD_W'(header);
    end
    for (int unsigned index = 0; index < MAP_WORDS; index++) begin
      if (word_index == WORD_INDEX_W'(SET_WORD_FROZEN + index)) begin
        word_s0 = frozen_q[index*WORD_W+:WORD_W];
      end
      if (word_index == WORD_INDEX_W'(SET_WORD_CRC + index)) begin
        word_s0 = crc_map[index*WORD_W+:WORD_W];
      end
      if (word_index == WORD_INDEX_W'(SET_WORD_RATE0 + index)) begin
        word_s0 = rate0_map[index*WORD_W+:WORD_W];
      end
    end
    for (int unsigned index = 0; index < MARK_WORDS; index++) begin
      if (word_index == WORD_INDEX_W'(SET_WORD_MARKS + index)) begin
        word_s0 = marks[index];
      end
    end
    for (int unsigned index = 0; index < CLASS_WORDS; index++) begin
      if (word_index == WORD_INDEX_W'(SET_WORD_CLASS + index)) begin
        word_s0 = class_map[index*SET_CLASS_PER_WORD+:SET_CLASS_PER_WORD];
      end
    end
  end

  // Register the selected word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word <= '0;
    end else begin
      word <= word_s0;
    end
  end

  assign header_valid = state_q == WALK_DONE;
  assign header_code_log = code_log_q;
  assign header_rm = rm_q;
  assign header_cycles = cycles;
  assign image_valid = state_q == WALK_DONE;

endmodule : tk_fset_walk
