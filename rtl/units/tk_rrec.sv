// Rate recovery

module tk_rrec
  import tk_pkg::*;
  import tk_tables_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         flush,
    input  logic                                         sched_rrec_valid,
    output logic                                         rrec_sched_ready,
    input  tk_rrec_job_t                                 sched_rrec_job,
    output logic                                         rrec_llrbuf_rd_valid,
    output logic                                         rrec_llrbuf_rd_bank,
    output logic         [               1:0]            rrec_llrbuf_rd_quarter,
    output logic         [QUARTER_ADDR_W-1:0]            rrec_llrbuf_rd_addr,
    input  logic         [         LANES-1:0][LLR_W-1:0] llrbuf_rrec_rd_data,
    output logic         [               1:0]            rrec_core_wr_valid,
    output logic         [               4:0]            rrec_core_wr_row,
    output logic         [         LANES-1:0][LLR_W-1:0] rrec_core_wr_data,
    output logic                                         rrec_sched_done
);

  localparam int unsigned LaneW = $clog2(LANES);
  localparam int unsigned EntryW = CODE_LOG_MAX;
  localparam int unsigned Rows = CODE_MAX / LANES;
  localparam int unsigned RowW = EntryW - LaneW;
  localparam int unsigned WordW = $clog2(CCE_WORDS);
  localparam int unsigned SlotW = $clog2(QUARTER_CCES);
  localparam int unsigned CceCountW = 5;
  localparam int unsigned SubW = $clog2(TK_SUBBLOCK_PATTERN_N);
  localparam int unsigned Shifts = CODE_LOG_MAX - CODE_LOG_MIN + 1;
  localparam int unsigned Window = 2 * LANES;
  localparam int unsigned WindowW = $clog2(Window);
  localparam int unsigned PickCodes = 8;
  localparam int unsigned PickCodeW = $clog2(PickCodes);
  localparam logic [PickCodeW-1:0] PickForce = PickCodeW'(PickCodes - 1);
  localparam int unsigned ShortLanes = CCE_LLRS - (CCE_WORDS - 1) * LANES;
  localparam logic [WordW-1:0] WordLast = WordW'(CCE_WORDS - 1);
  localparam logic [QUARTER_ADDR_W-1:0] AddrLast = QUARTER_ADDR_W'(QUARTER_WORDS - 1);
  localparam logic signed [LLR_W-1:0] AccMax = LLR_W'(LLR_MAX);
  localparam logic signed [LLR_W-1:0] AccMin = -AccMax;

  typedef logic [TK_SUBBLOCK_PATTERN_N-1:0][SubW-1:0] sub_table_t;
  typedef logic [LANES-1:0][PickCodes-1:0][WindowW-1:0] pick_source_t;
  typedef logic [LANES-1:0][Window-1:0][PickCodeW-1:0] pick_code_t;

  function automatic sub_table_t invert_pattern();
    sub_table_t inverse;
    inverse = '0;
    for (int index = 0; index < TK_SUBBLOCK_PATTERN_N; index++) begin
      inverse[TK_SUBBLOCK_PATTERN[index]] = SubW'(index);
    end
    return inverse;
  endfunction

  localparam sub_table_t SubblockInverse = invert_pattern();

  // Accumulator entry m whose codeword position J(m) is lane of row
  function automatic logic [EntryW-1:0] source_entry(
      input logic [2:0] shift, input logic [RowW-1:0] row, input logic [LaneW-1:0] lane);
    logic [EntryW-1:0] position;
    logic [  SubW-1:0] sub;
    logic [EntryW-1:0] low_mask;
    position = {row, lane};
    sub = SubW'(position >> shift);
    low_mask = (EntryW'(1) << shift) - 1'b1;
    return (EntryW'(SubblockInverse[sub]) << shift) | (position & low_mask);
  endfunction

  // Every output row draws on two neighbouring accumulator rows
  function automatic bit gather_fits();
    for (int code_log = CODE_LOG_MIN; code_log <= CODE_LOG_MAX; code_log++) begin
      for (int row = 0; row < (1 << (code_log - LaneW)); row++) begin
        logic [RowW-1:0] first_row;
        first_row = RowW'(source_entry(3'(code_log - CODE_LOG_MIN), RowW'(row), '0) >> LaneW);
        for (int lane = 0; lane < LANES; lane++) begin
          logic [RowW-1:0] lane_row;
          lane_row =
              RowW'(source_entry(3'(code_log - CODE_LOG_MIN), RowW'(row), LaneW'(lane)) >> LaneW);
          if (lane_row != first_row && lane_row != first_row + 1'b1) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Window position that lane takes for one output row
  function automatic logic [WindowW-1:0] window_pick(
      input logic [2:0] shift, input logic [RowW-1:0] row, input logic [LaneW-1:0] lane);
    logic [EntryW-1:0] first;
    logic [EntryW-1:0] entry;
    first = source_entry(shift, row, '0);
    entry = source_entry(shift, row, lane);
    return {entry[LaneW] ^ first[LaneW], entry[LaneW-1:0]};
  endfunction

  // List the window positions each lane can take over every code length
  function automatic pick_source_t pick_sources();
    pick_source_t sources;
    sources = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      int count;
      count = 0;
      for (int code_log = CODE_LOG_MIN; code_log <= CODE_LOG_MAX; code_log++) begin
        for (int row = 0; row < (1 << (code_log - LaneW)); row++) begin
          logic [WindowW-1:0] pick;
          bit known;
          pick  = window_pick(3'(code_log - CODE_LOG_MIN), RowW'(row), LaneW'(lane));
          known = 1'b0;
          for (int code = 0; code < count; code++) begin
            if (sources[lane][code] == pick) known = 1'b1;
          end
          if (!known) begin
            if (count < PickCodes - 1) sources[lane][count] = pick;
            count++;
          end
        end
      end
    end
    return sources;
  endfunction

  // Count the positions of the busiest lane
  function automatic int pick_count_max();
    int largest;
    largest = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      int count;
      logic [Window-1:0] seen;
      seen = '0;
      for (int code_log = CODE_LOG_MIN; code_log <= CODE_LOG_MAX; code_log++) begin
        for (int row = 0; row < (1 << (code_log - LaneW)); row++) begin
          seen[window_pick(3'(code_log-CODE_LOG_MIN), RowW'(row), LaneW'(lane))] = 1'b1;
        end
      end
      count = $countones(seen);
      if (count > largest) largest = count;
    end
    return largest;
  endfunction

  // Number the positions of each lane, leaving the last code for the forced value
  function automatic pick_code_t pick_codes(input pick_source_t sources);
    pick_code_t codes;
    codes = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int code = PickCodes - 2; code >= 0; code--) begin
        codes[lane][sources[lane][code]] = PickCodeW'(code);
      end
    end
    return codes;
  endfunction

  localparam pick_source_t PickSource = pick_sources();
  localparam pick_code_t PickCode = pick_codes(PickSource);

  if (!gather_fits()) begin : g_gather_check
    $error("tk_rrec: an output row needs more than two accumulator rows");
  end

  if (pick_count_max() > PickCodes - 1) begin : g_pick_check
    $error("tk_rrec: a lane takes more window positions than the pick codes hold");
  end

  // Accept job
  logic busy_q;
  logic job_start_s0;

  assign rrec_sched_ready = ~busy_q | rrec_sched_done;
  assign job_start_s0 = sched_rrec_valid & rrec_sched_ready & ~flush;

  // Latch job settings
  logic job_core_q;
  logic [Shifts-1:0] job_shift_hot_q;
  logic job_shorten_q;
  logic [E_W-1:0] job_e_q;
  logic [EntryW-1:0] entry_mask_q;
  logic [EntryW-1:0] start_mask_s0;

  assign start_mask_s0 = EntryW'((1 << sched_rrec_job.code_log) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_core_q <= 1'b0;
      job_shift_hot_q <= '0;
      job_shorten_q <= 1'b0;
      job_e_q <= '0;
      entry_mask_q <= '0;
    end else if (job_start_s0) begin
      job_core_q <= sched_rrec_job.core;
      job_shift_hot_q <= Shifts'(1) << (sched_rrec_job.code_log - 4'(CODE_LOG_MIN));
      job_shorten_q <= sched_rrec_job.rm_mode == RM_SHORTEN;
      job_e_q <= sched_rrec_job.e;
      entry_mask_q <= start_mask_s0;
    end
  end

  // Issue soft-bit reads
  logic [WordW-1:0] read_word_q;
  logic [CceCountW-1:0] read_cces_left_q;
  logic [EntryW-1:0] read_entry_q;
  logic read_last_s0;
  logic [SlotW-1:0] start_slot_s0;
  logic [EntryW-1:0] start_entry_s0;

  assign read_last_s0 = (read_word_q == WordLast) & (read_cces_left_q == '0);
  assign start_slot_s0 = sched_rrec_job.first_cce[SlotW-1:0];

  // Puncturing starts at entry N - E, which is -E modulo N.
  assign start_entry_s0 = (sched_rrec_job.rm_mode == RM_PUNCTURE)
                        ? EntryW'(-sched_rrec_job.e) & start_mask_s0
                        : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrec_llrbuf_rd_valid <= 1'b0;
      rrec_llrbuf_rd_bank <= 1'b0;
      rrec_llrbuf_rd_quarter <= '0;
      rrec_llrbuf_rd_addr <= '0;
      read_word_q <= '0;
      read_cces_left_q <= '0;
      read_entry_q <= '0;
    end else if (flush) begin
      rrec_llrbuf_rd_valid <= 1'b0;
    end else if (job_start_s0) begin
      rrec_llrbuf_rd_valid <= 1'b1;
      rrec_llrbuf_rd_bank <= sched_rrec_job.bank;
      rrec_llrbuf_rd_quarter <= sched_rrec_job.window_base + sched_rrec_job.first_cce[CCE_W-1-:2];
      rrec_llrbuf_rd_addr <= {start_slot_s0, 3'b000} - QUARTER_ADDR_W'(start_slot_s0);
      read_word_q <= '0;
      read_cces_left_q <= al_cces(sched_rrec_job.al_code) - 1'b1;
      read_entry_q <= start_entry_s0;
    end else if (rrec_llrbuf_rd_valid) begin
      rrec_llrbuf_rd_valid <= ~read_last_s0;
      if (rrec_llrbuf_rd_addr == AddrLast) begin
        rrec_llrbuf_rd_addr <= '0;
        rrec_llrbuf_rd_quarter <= rrec_llrbuf_rd_quarter + 1'b1;
      end else begin
        rrec_llrbuf_rd_addr <= rrec_llrbuf_rd_addr + 1'b1;
      end
      if (read_word_q == WordLast) begin
        read_word_q <= '0;
        read_cces_left_q <= read_cces_left_q - 1'b1;
        read_entry_q <= (read_entry_q + EntryW'(ShortLanes)) & entry_mask_q;
      end else begin
        read_word_q  <= read_word_q + 1'b1;
        read_entry_q <= (read_entry_q + EntryW'(LANES)) & entry_mask_q;
      end
    end
  end

  // Follow read data
  logic data_valid_s1;
  logic data_last_s1;
  logic data_short_s1;
  logic [EntryW-1:0] data_entry_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_s1 <= 1'b0;
      data_last_s1  <= 1'b0;
      data_short_s1 <= 1'b0;
      data_entry_s1 <= '0;
    end else if (flush) begin
      data_valid_s1 <= 1'b0;
      data_last_s1  <= 1'b0;
    end else begin
      data_valid_s1 <= rrec_llrbuf_rd_valid;
      data_last_s1  <= rrec_llrbuf_rd_valid & read_last_s0;
      if (rrec_llrbuf_rd_valid) begin
        data_short_s1 <= read_word_q == WordLast;
        data_entry_s1 <= read_entry_q;
      end
    end
  end

  // Rotate word onto entry lanes
  logic [LaneW-1:0] data_shift_s1;
  logic [LANES-1:0] data_lane_valid_s1;
  logic [LANES-1:0][LLR_W-1:0] data_rotated_s1;
  logic [LANES-1:0] data_rotated_valid_s1;
  logic [LANES-1:0] data_upper_s1;
  logic [RowW-1:0] data_row_s1;
  logic [RowW-1:0] data_next_row_s1;

  assign data_shift_s1 = data_entry_s1[LaneW-1:0];
  assign data_lane_valid_s1 = data_short_s1 ? LANES'((1 << ShortLanes) - 1) : '1;

  always_comb begin
    logic [LANES-1:0][LLR_W-1:0] lanes;
    logic [LANES-1:0] valid;
    lanes = llrbuf_rrec_rd_data;
    valid = data_lane_valid_s1;
    for (int level = 0; level < LaneW; level++) begin
      logic [LANES-1:0][LLR_W-1:0] lanes_in;
      logic [LANES-1:0] valid_in;
      lanes_in = lanes;
      valid_in = valid;
      for (int lane = 0; lane < LANES; lane++) begin
        if (data_shift_s1[level]) begin
          lanes[lane] = lanes_in[(lane+LANES-(1<<level))%LANES];
          valid[lane] = valid_in[(lane+LANES-(1<<level))%LANES];
        end
      end
    end
    data_rotated_s1 = lanes;
    data_rotated_valid_s1 = valid;
  end

  assign data_row_s1 = data_entry_s1[EntryW-1:LaneW];
  assign data_next_row_s1 = (data_row_s1 + 1'b1) & entry_mask_q[EntryW-1:LaneW];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      data_upper_s1[lane] = LaneW'(lane) >= data_shift_s1;
    end
  end

  // Register rotated word
  logic acc_valid_s2;
  logic [LANES-1:0][LLR_W-1:0] acc_addend_s2;
  logic [LANES-1:0] acc_lane_valid_s2;
  logic [LANES-1:0] acc_upper_s2;
  logic [RowW-1:0] acc_row_s2;
  logic [RowW-1:0] acc_next_row_s2;
  logic [Rows-1:0] acc_row_hot_s2;
  logic [Rows-1:0] acc_next_row_hot_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_s2 <= 1'b0;
    end else if (flush) begin
      acc_valid_s2 <= 1'b0;
    end else begin
      acc_valid_s2 <= data_valid_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_lane_valid_s2 <= '0;
      acc_upper_s2 <= '0;
      acc_row_s2 <= '0;
      acc_next_row_s2 <= '0;
      acc_row_hot_s2 <= '0;
      acc_next_row_hot_s2 <= '0;
    end else if (data_valid_s1) begin
      acc_lane_valid_s2 <= data_rotated_valid_s1;
      acc_upper_s2 <= data_upper_s1;
      acc_row_s2 <= data_row_s1;
      acc_next_row_s2 <= data_next_row_s1;
      acc_row_hot_s2 <= Rows'(1'b1) << data_row_s1;
      acc_next_row_hot_s2 <= Rows'(1'b1) << data_next_row_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_s1) begin
      acc_addend_s2 <= data_rotated_s1;
    end
  end

  // Step gather rows
  logic gather_valid_c0;
  logic gather_last_c0;
  logic [RowW-1:0] gather_row_c0;

  assign gather_last_c0 = gather_row_c0 == entry_mask_q[EntryW-1:LaneW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_valid_c0 <= 1'b0;
      gather_row_c0   <= '0;
    end else if (flush) begin
      gather_valid_c0 <= 1'b0;
      gather_row_c0   <= '0;
    end else if (data_last_s1) begin
      gather_valid_c0 <= 1'b1;
      gather_row_c0   <= '0;
    end else if (gather_valid_c0) begin
      gather_valid_c0 <= ~gather_last_c0;
      gather_row_c0   <= gather_row_c0 + 1'b1;
    end
  end

  // Map channel positions to accumulator entries, one candidate per code length
  logic [LANES-1:0][EntryW-1:0] gather_entry_c0;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      gather_entry_c0[lane] = '0;
      for (int shift = 0; shift < Shifts; shift++) begin
        logic [EntryW-1:0] candidate;
        candidate = source_entry(3'(shift), gather_row_c0, LaneW'(lane));
        gather_entry_c0[lane] = gather_entry_c0[lane]
                                | (candidate & {EntryW{job_shift_hot_q[shift]}});
      end
    end
  end

  logic gather_valid_c1;
  logic gather_last_c1;
  logic [RowW-1:0] gather_row_c1;
  logic [LANES-1:0][EntryW-1:0] gather_entry_c1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_valid_c1 <= 1'b0;
      gather_last_c1  <= 1'b0;
    end else if (flush) begin
      gather_valid_c1 <= 1'b0;
      gather_last_c1  <= 1'b0;
    end else begin
      gather_valid_c1 <= gather_valid_c0;
      gather_last_c1  <= gather_valid_c0 & gather_last_c0;
    end
  end

  always_ff @(posedge clk) begin
    gather_row_c1   <= gather_row_c0;
    gather_entry_c1 <= gather_entry_c0;
  end

  // Code each lane's window position, forced entries on the last code
  logic [RowW-1:0] gather_first_row_c1;
  logic [LANES-1:0][PickCodeW-1:0] gather_code_c1;

  assign gather_first_row_c1 = gather_entry_c1[0][EntryW-1:LaneW];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [WindowW-1:0] pick;
      pick = {
        gather_entry_c1[lane][LaneW] ^ gather_first_row_c1[0], gather_entry_c1[lane][LaneW-1:0]
      };
      if (job_shorten_q && E_W'(gather_entry_c1[lane]) >= job_e_q) begin
        gather_code_c1[lane] = PickForce;
      end else begin
        gather_code_c1[lane] = PickCode[lane][pick];
      end
    end
  end

  // Read two accumulator rows
  // A row read while the word ahead of it is being added takes the new sum of
  // every lane that the word writes, so that back-to-back words accumulate.
  logic [LANES-1:0][LLR_W-1:0] acc_sum_s2;
  logic [Rows-1:0][LANES-1:0][LLR_W-1:0] acc_q;
  logic window_load;
  logic [RowW-1:0] window_row_a;
  logic [RowW-1:0] window_row_b;
  logic [LANES-1:0][LLR_W-1:0] window_a_s1;
  logic [LANES-1:0][LLR_W-1:0] window_b_s1;
  logic [LANES-1:0][LLR_W-1:0] window_a_q;
  logic [LANES-1:0][LLR_W-1:0] window_b_q;

  assign window_load  = data_valid_s1 | gather_valid_c1;
  assign window_row_a = data_valid_s1 ? data_row_s1 : gather_first_row_c1;
  assign window_row_b = data_valid_s1 ? data_next_row_s1 : gather_first_row_c1 + 1'b1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic written;
      logic [RowW-1:0] written_row;
      written = acc_valid_s2 & acc_lane_valid_s2[lane];
      written_row = acc_upper_s2[lane] ? acc_row_s2 : acc_next_row_s2;
      window_a_s1[lane] = (written && written_row == window_row_a)
                          ? acc_sum_s2[lane] : acc_q[window_row_a][lane];
      window_b_s1[lane] = (written && written_row == window_row_b)
                          ? acc_sum_s2[lane] : acc_q[window_row_b][lane];
    end
  end

  always_ff @(posedge clk) begin
    if (window_load) begin
      window_a_q <= window_a_s1;
      window_b_q <= window_b_s1;
    end
  end

  // Add words into accumulator
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [LLR_W:0] sum;
      logic [LLR_W-1:0] current;
      current = acc_upper_s2[lane] ? window_a_q[lane] : window_b_q[lane];
      sum = $signed({current[LLR_W-1], current}) +
          $signed({acc_addend_s2[lane][LLR_W-1], acc_addend_s2[lane]});
      if (sum > (LLR_W + 1)'(LLR_MAX)) begin
        acc_sum_s2[lane] = AccMax;
      end else if (sum < -(LLR_W + 1)'(LLR_MAX)) begin
        acc_sum_s2[lane] = AccMin;
      end else begin
        acc_sum_s2[lane] = sum[LLR_W-1:0];
      end
    end
  end

  // Clear the accumulator the cycle after the request, ahead of the first word
  logic acc_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_clear_q <= 1'b0;
    end else begin
      acc_clear_q <= job_start_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_clear_q) begin
      acc_q <= '0;
    end else if (acc_valid_s2) begin
      for (int row = 0; row < Rows; row++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (acc_lane_valid_s2[lane]
              && (acc_upper_s2[lane] ? acc_row_hot_s2[row] : acc_next_row_hot_s2[row])) begin
            acc_q[row][lane] <= acc_sum_s2[lane];
          end
        end
      end
    end
  end

  // Carry codes to the pick
  logic gather_valid_c2;
  logic gather_last_c2;
  logic [RowW-1:0] gather_row_c2;
  logic [LANES-1:0][PickCodeW-1:0] gather_code_c2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_valid_c2 <= 1'b0;
      gather_last_c2  <= 1'b0;
    end else if (flush) begin
      gather_valid_c2 <= 1'b0;
      gather_last_c2  <= 1'b0;
    end else begin
      gather_valid_c2 <= gather_valid_c1;
      gather_last_c2  <= gather_last_c1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_row_c2  <= '0;
      gather_code_c2 <= '0;
    end else if (gather_valid_c1) begin
      gather_row_c2  <= gather_row_c1;
      gather_code_c2 <= gather_code_c1;
    end
  end

  // Pick channel LLRs
  logic [Window-1:0][LLR_W-1:0] gather_window_c2;
  logic [ LANES-1:0][LLR_W-1:0] gather_data_c2;

  assign gather_window_c2 = {window_b_q, window_a_q};

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [PickCodes-1:0][LLR_W-1:0] choices;
      for (int code = 0; code < PickCodes - 1; code++) begin
        choices[code] = gather_window_c2[PickSource[lane][code]];
      end
      choices[PickForce]   = AccMax;
      gather_data_c2[lane] = choices[gather_code_c2[lane]];
    end
  end

  // Write channel buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrec_core_wr_valid <= '0;
      rrec_core_wr_row <= '0;
      rrec_sched_done <= 1'b0;
    end else if (flush) begin
      rrec_core_wr_valid <= '0;
      rrec_sched_done <= 1'b0;
    end else begin
      rrec_core_wr_valid <= gather_valid_c2 ? 2'(1) << job_core_q : '0;
      rrec_sched_done <= gather_last_c2;
      if (gather_valid_c2) begin
        rrec_core_wr_row <= gather_row_c2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gather_valid_c2) begin
      rrec_core_wr_data <= gather_data_c2;
    end
  end

  // Hold busy until done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (flush) begin
      busy_q <= 1'b0;
    end else if (job_start_s0) begin
      busy_q <= 1'b1;
    end else if (rrec_sched_done) begin
      busy_q <= 1'b0;
    end
  end

endmodule : tk_rrec
