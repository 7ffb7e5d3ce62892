// Frozen-set information marks

module tk_fset_marks
  import tk_pkg::*;
  import tk_tables_pkg::*;
#(
    parameter int unsigned WORD_W     = 64,
    parameter int unsigned MARK_WORDS = 21
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,
    input  logic                              start,
    input  logic                              stop,
    input  logic                              bcast,
    input  logic [       K_W-1:0]             k,
    output logic                              done,
    output logic [MARK_WORDS-1:0][WORD_W-1:0] marks,
    output logic [     K_MAX-1:0]             crc_order
);

  localparam int unsigned STEP_LANES = 8;
  localparam int unsigned LANE_W = $clog2(STEP_LANES);
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned MARK_W = WORD_W / STEP_LANES;
  localparam int unsigned ROWS = (TK_IL_PATTERN_N + STEP_LANES - 1) / STEP_LANES;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned INDEX_W = ROW_W + LANE_W;
  localparam int unsigned WORD_INDEX_W = $clog2(MARK_WORDS);
  localparam int unsigned STAGE_W = 2 * WORD_W;
  localparam logic [K_W-1:0] PATTERN_SIZE = K_W'(TK_IL_PATTERN_N);
  localparam logic [MARK_W-1:0] FIRST_CRC_MARK = MARK_W'(TK_IL_PATTERN_N - CRC_W);
  localparam int unsigned ORDER_W = K_MAX + STEP_LANES;
  localparam int unsigned POSITION_W = WORD_INDEX_W + LANE_W;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS - 1);

  typedef logic [STEP_LANES-1:0][MARK_W-1:0] row_marks_t;

  // Pattern entries of one row, zero past the table
  function automatic row_marks_t row_pattern(input logic [ROW_W-1:0] row);
    row_marks_t entries;
    for (int unsigned lane = 0; lane < STEP_LANES; lane++) begin
      logic [INDEX_W-1:0] index;
      index = {row, LANE_W'(lane)};
      entries[lane] = (index < INDEX_W'(TK_IL_PATTERN_N)) ? TK_IL_PATTERN[index] : '0;
    end
    return entries;
  endfunction

  // Lanes of one row that fall inside the table
  function automatic logic [STEP_LANES-1:0] row_in_table(input logic [ROW_W-1:0] row);
    logic [STEP_LANES-1:0] present;
    for (int unsigned lane = 0; lane < STEP_LANES; lane++) begin
      present[lane] = {row, LANE_W'(lane)} < INDEX_W'(TK_IL_PATTERN_N);
    end
    return present;
  endfunction

  // Row issue
  logic                                    running_q;
  logic                                    issue_q;
  logic [       ROW_W-1:0]                 row_q;
  logic                                    bcast_q;
  logic [         K_W-1:0]                 k_q;
  logic [         K_W-1:0]                 offset_q;
  logic [         K_W-1:0]                 crc_first_q;
  logic [  STEP_LANES-1:0]                 in_table_q;
  logic [  STEP_LANES-1:0][    MARK_W-1:0] pattern_q;

  // Lane select, stage m1
  logic                                    valid_m1;
  logic [  STEP_LANES-1:0]                 keep_m1;
  logic [  STEP_LANES-1:0][    MARK_W-1:0] value_m1;
  logic [  STEP_LANES-1:0]                 crc_m1;

  // Compaction, stage m2
  logic                                    valid_m2;
  logic [     COUNT_W-1:0]                 count_m2;
  logic [  STEP_LANES-1:0][    MARK_W-1:0] packed_m2;
  logic [  STEP_LANES-1:0]                 crc_packed_m2;

  // Word assembly, stage m3
  logic [     STAGE_W-1:0]                 staging_q;
  logic [      LANE_W-1:0]                 fill_q;
  logic [WORD_INDEX_W-1:0]                 word_q;
  logic                                    done_q;
  logic [     ORDER_W-1:0]                 crc_order_q;

  logic [  STEP_LANES-1:0]                 keep_s0;
  logic [  STEP_LANES-1:0][    MARK_W-1:0] value_s0;
  logic [  STEP_LANES-1:0]                 crc_s0;
  logic [  STEP_LANES-1:0][STEP_LANES-1:0] slot_hot_s1;
  logic [     COUNT_W-1:0]                 count_s1;
  logic [  STEP_LANES-1:0][    MARK_W-1:0] packed_s1;
  logic [  STEP_LANES-1:0]                 crc_packed_s1;
  logic [  POSITION_W-1:0]                 position;
  logic [     STAGE_W-1:0]                 appended_s2;
  logic [       COUNT_W:0]                 total_s2;
  logic                                    finish;

  // Select the lanes of this row
  // The pattern entries of a row are read into pattern_q a cycle ahead, so
  // the table lookup stays off the path into stage m1.
  always_comb begin
    for (int unsigned lane = 0; lane < STEP_LANES; lane++) begin
      logic [INDEX_W-1:0] index;
      index = {row_q, LANE_W'(lane)};
      if (bcast_q) begin
        keep_s0[lane]  = index < k_q;
        value_s0[lane] = index;
        crc_s0[lane]   = index >= crc_first_q;
      end else begin
        keep_s0[lane]  = in_table_q[lane] && (pattern_q[lane] >= offset_q);
        value_s0[lane] = pattern_q[lane] - offset_q;
        crc_s0[lane]   = pattern_q[lane] >= FIRST_CRC_MARK;
      end
    end
  end

  // Compact the kept lanes to the low bytes
  // Each lane carries its slot as a one-hot position, which a chain of
  // shifts builds faster than a count followed by compares.
  always_comb begin
    logic [COUNT_W-1:0] running;
    logic [STEP_LANES-1:0] hot;
    running = '0;
    for (int unsigned lane = 0; lane < STEP_LANES; lane++) begin
      running = running + COUNT_W'(keep_m1[lane]);
    end
    count_s1 = running;

    hot = STEP_LANES'(1);
    for (int unsigned lane = 0; lane < STEP_LANES; lane++) begin
      slot_hot_s1[lane] = hot;
      if (keep_m1[lane]) hot = hot << 1;
    end

    for (int unsigned slot = 0; slot < STEP_LANES; slot++) begin
      packed_s1[slot] = '0;
      crc_packed_s1[slot] = 1'b0;
      for (int unsigned lane = 0; lane < STEP_LANES; lane++) begin
        if (keep_m1[lane] && slot_hot_s1[lane][slot]) begin
          packed_s1[slot] = packed_s1[slot] | value_m1[lane];
          crc_packed_s1[slot] = crc_packed_s1[slot] | crc_m1[lane];
        end
      end
    end
  end

  // Append the packed marks behind the staged ones
  always_comb begin
    appended_s2 = staging_q | ({{WORD_W{1'b0}}, packed_m2} << (MARK_W * fill_q));
    total_s2 = (COUNT_W + 1)'(fill_q) + (COUNT_W + 1)'(count_m2);
  end

  assign finish = running_q && !issue_q && !valid_m1 && !valid_m2;

  // Issue one row per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      issue_q <= 1'b0;
      row_q <= '0;
      bcast_q <= 1'b0;
      k_q <= '0;
      offset_q <= '0;
      crc_first_q <= '0;
    end else if (flush || stop) begin
      running_q <= 1'b0;
      issue_q <= 1'b0;
      row_q <= '0;
    end else if (start) begin
      running_q <= 1'b1;
      issue_q <= 1'b1;
      row_q <= '0;
      bcast_q <= bcast;
      k_q <= k;
      offset_q <= PATTERN_SIZE - k;
      crc_first_q <= k - K_W'(CRC_W);
    end else begin
      if (issue_q) begin
        row_q <= row_q + 1'b1;
        if (row_q == LAST_ROW) begin
          issue_q <= 1'b0;
        end
      end
      if (finish) begin
        running_q <= 1'b0;
      end
    end
  end

  // Read the pattern row that issues next
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_table_q <= '0;
      pattern_q  <= '0;
    end else if (start) begin
      in_table_q <= row_in_table('0);
      pattern_q  <= row_pattern('0);
    end else if (issue_q) begin
      in_table_q <= row_in_table(row_q + 1'b1);
      pattern_q  <= row_pattern(row_q + 1'b1);
    end
  end

  // Register lane selection and compaction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1 <= 1'b0;
      valid_m2 <= 1'b0;
    end else if (flush || stop || start) begin
      valid_m1 <= 1'b0;
      valid_m2 <= 1'b0;
    end else begin
      valid_m1 <= issue_q;
      valid_m2 <= valid_m1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_m1   <= '0;
      value_m1  <= '0;
      crc_m1    <= '0;
      count_m2  <= '0;
      packed_m2 <= '0;
      crc_packed_m2 <= '0;
    end else begin
      if (issue_q) begin
        keep_m1  <= keep_s0;
        value_m1 <= value_s0;
        crc_m1   <= crc_s0;
      end
      if (valid_m1) begin
        count_m2 <= count_s1;
        packed_m2 <= packed_s1;
        crc_packed_m2 <= crc_packed_s1;
      end
    end
  end

  // Write the open word and the one behind it on every row
  // Partial words are written too and later overwritten, so that the word
  // enables do not wait for the fill count. The marks are read only once done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_q <= '0;
      fill_q <= '0;
      word_q <= '0;
      marks <= '0;
    end else if (start) begin
      staging_q <= '0;
      fill_q <= '0;
      word_q <= '0;
      marks <= '0;
    end else begin
      if (valid_m2) begin
        for (int unsigned word = 0; word < MARK_WORDS; word++) begin
          if (word_q == WORD_INDEX_W'(word)) begin
            marks[word] <= appended_s2[WORD_W-1:0];
          end else if (word_q + 1'b1 == WORD_INDEX_W'(word)) begin
            marks[word] <= appended_s2[STAGE_W-1:WORD_W];
          end
        end
        if (total_s2 >= (COUNT_W + 1)'(STEP_LANES)) begin
          staging_q <= appended_s2 >> WORD_W;
          fill_q <= LANE_W'(total_s2 - (COUNT_W + 1)'(STEP_LANES));
          word_q <= word_q + 1'b1;
        end else begin
          staging_q <= appended_s2;
          fill_q <= LANE_W'(total_s2);
        end
      end
    end
  end

  // Place the CRC flags of each row behind the earlier ones
  assign position = {word_q, fill_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_order_q <= '0;
    end else if (start) begin
      crc_order_q <= '0;
    end else if (valid_m2) begin
      crc_order_q <= crc_order_q | (ORDER_W'(crc_packed_m2) << position);
    end
  end

  // Flag the marks complete
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (flush || stop || start) begin
      done_q <= 1'b0;
    end else if (finish) begin
      done_q <= 1'b1;
    end
  end

  assign done = done_q;
  assign crc_order = crc_order_q[K_MAX-1:0];

endmodule : tk_fset_marks
