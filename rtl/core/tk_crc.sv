// CRC check, pruning and result

module tk_crc
  import tk_pkg::*;
  import tk_tables_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     flush,
    input  logic                                     core_crc_start,
    input  tk_core_job_t                             core_crc_job,
    input  logic                                     fset_core_wr_valid,
    input  logic            [         4:0]           fset_core_wr_addr,
    input  logic            [        63:0]           fset_core_wr_data,
    input  tk_op_t                                   walk_crc_op_s1,
    input  logic                                     walk_crc_end,
    input  tk_select_t                               sort_core_select,
    input  logic            [LIST_MAX-1:0]           sort_crc_live,
    input  logic            [LIST_MAX-1:0][PM_W-1:0] sort_crc_metric,
    input  logic            [  NORM_W-1:0]           sort_crc_norm,
    output logic            [LIST_MAX-1:0]           crc_sort_fail,
    output logic                                     crc_core_halt,
    output logic                                     crc_core_done,
    output tk_core_result_t                          crc_core_result
);

  localparam int CANDS = 2 * LIST_MAX;
  localparam int MARK_FIRST = 9;
  localparam int MARK_WORDS = 21;
  localparam int MARK_WORD_W = $clog2(MARK_WORDS);
  localparam int MARK_ADDR_W = MARK_WORD_W + 1;
  localparam int POW_INDEX_W = 9;
  localparam int REL_SUM_W = PM_W + NORM_W;
  localparam int TABLE_ENTRIES = 1 << K_W;

  typedef logic [CRC_W-1:0] crc_table_t[TABLE_ENTRIES];

  // Pad the CRC tables to a power of two so no read falls off the end
  function automatic crc_table_t pad_ones();
    crc_table_t padded;
    for (int a = 0; a < TABLE_ENTRIES; a++) begin
      padded[a] = '0;
      if (a < TK_CRC24C_ONES_N) begin
        padded[a] = TK_CRC24C_ONES[a];
      end
    end
    return padded;
  endfunction

  function automatic crc_table_t pad_pow();
    crc_table_t padded;
    for (int k = 0; k < TABLE_ENTRIES; k++) begin
      padded[k] = '0;
      if (k < TK_CRC24C_POW_N) begin
        padded[k] = TK_CRC24C_POW[k];
      end
    end
    return padded;
  endfunction

  localparam crc_table_t ONES_TABLE = pad_ones();
  localparam crc_table_t POW_TABLE = pad_pow();

  logic fill_select_q;
  logic run_select_q;
  logic [1:0][K_W-1:0] header_a_prime_q;
  logic [1:0] header_bcast_q;
  tk_set_header_t wr_header;
  logic mark_wr_enable;
  logic [MARK_ADDR_W-1:0] mark_wr_addr;
  logic [MARK_ADDR_W-1:0] mark_rd_addr;
  logic [63:0] mark_rd_word;

  logic init_q;
  logic running_q;
  logic early_term_q;
  logic [CARRIER_W-1:0] carrier_q;
  logic [ATTEMPT_W-1:0] attempt_q;
  logic [RNTIS-1:0] rnti_mask_q;
  logic [RNTIS-1:0][RNTI_W-1:0] rnti_q;
  logic [K_W-1:0] a_prime_q;
  logic bcast_q;
  logic [CRC_W-1:0] syndrome_init;

  logic info_read;
  logic info_decode;
  logic info_select;
  logic [K_W-1:0] mark;
  logic [POW_INDEX_W-1:0] pow_index;
  logic [CRC_W-1:0] delta;
  logic [RNTIS-1:0] rnti_bits;
  logic [K_MAX-1:0] mark_onehot;

  logic payload_q;
  logic parity_q;
  logic [4:0] check_bit_q;
  logic [POW_INDEX_W-1:0] pow_index_q;
  logic [RNTIS-1:0] rnti_bits_q;
  logic [K_W-1:0] mark_q;

  logic [LIST_MAX-1:0][CRC_W-1:0] syndrome_q;
  logic [LIST_MAX-1:0][RNTIS-1:0] mask_q;
  logic [LIST_MAX-1:0][K_MAX-1:0] decided_q;
  logic select_q;
  logic [CANDS-1:0] cand_fail_q;
  logic [LIST_MAX-1:0] select_live_q;
  logic [LIST_MAX-1:0][LIST_W-1:0] select_parent_q;
  logic [LIST_MAX-1:0] select_bit_q;

  logic [CANDS-1:0][RNTIS-1:0] cand_mask;
  logic [CANDS-1:0] cand_fail;

  logic [LIST_MAX-1:0] winner;
  logic [LIST_MAX-1:0] winner_q;
  logic found_q;
  logic [PM_W-1:0] win_metric_q;
  logic [NORM_W-1:0] win_norm_q;
  logic end_d1_q;
  logic end_d2_q;
  logic done_q;
  logic [COST_W-1:0] cycles_q;

  logic [K_MAX-1:0] win_bits;
  logic [RNTIS-1:0] win_mask;
  logic [RNTI_IDX_W-1:0] win_rnti;
  logic [REL_SUM_W-1:0] rel_sum;
  logic [REL_W-1:0] rel_metric;
  logic found_r_q;
  logic [RNTI_IDX_W-1:0] rnti_index_q;
  logic [REL_W-1:0] rel_metric_q;
  logic [K_MAX-1:0] bits_q;

  logic unused_inputs;

  assign unused_inputs = ^{core_crc_job.mode, core_crc_job.list_log, core_crc_job.predicted,
      walk_crc_op_s1.stage, walk_crc_op_s1.first, walk_crc_op_s1.last, walk_crc_op_s1.right,
      walk_crc_op_s1.leaf, wr_header.reserved, wr_header.predicted, wr_header.rm_mode,
      wr_header.code_log, wr_header.k, wr_header.e};

  // Swap set slots at every start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_select_q <= 1'b0;
      run_select_q  <= 1'b0;
    end else if (flush) begin
      fill_select_q <= 1'b0;
      run_select_q  <= 1'b0;
    end else if (core_crc_start) begin
      fill_select_q <= !fill_select_q;
      run_select_q  <= fill_select_q;
    end
  end

  // Keep the header fields of both slots
  assign wr_header = tk_set_header_t'(fset_core_wr_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_a_prime_q <= '0;
      header_bcast_q   <= '0;
    end else if (flush) begin
      header_a_prime_q <= '0;
      header_bcast_q   <= '0;
    end else if (fset_core_wr_valid && (fset_core_wr_addr == 5'd0)) begin
      header_a_prime_q[fill_select_q] <= wr_header.a_prime;
      header_bcast_q[fill_select_q]   <= wr_header.bcast;
    end
  end

  // Keep the marks of both slots
  assign mark_wr_enable = fset_core_wr_valid && (fset_core_wr_addr >= 5'(MARK_FIRST)) &&
      (fset_core_wr_addr < 5'(MARK_FIRST + MARK_WORDS));

  // Give each slot a power-of-two half of the RAM, so every read address is
  // in range. Words above the last mark word are never written or read.
  assign mark_wr_addr = {fill_select_q, fset_core_wr_addr - 5'(MARK_FIRST)};
  assign mark_rd_addr = {run_select_q, walk_crc_op_s1.info[K_W-1:3]};

  tk_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(2 ** MARK_ADDR_W)
  ) u_marks (
      .clk  (clk),
      .we   (mark_wr_enable),
      .waddr(mark_wr_addr),
      .wdata(fset_core_wr_data),
      .re   (info_read),
      .raddr(mark_rd_addr),
      .rdata(mark_rd_word)
  );

  // Latch the job at start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= 1'b0;
      running_q <= 1'b0;
      early_term_q <= 1'b0;
      carrier_q <= '0;
      attempt_q <= '0;
      rnti_mask_q <= '0;
      rnti_q <= '0;
    end else if (flush) begin
      init_q <= 1'b0;
      running_q <= 1'b0;
      early_term_q <= 1'b0;
      carrier_q <= '0;
      attempt_q <= '0;
      rnti_mask_q <= '0;
      rnti_q <= '0;
    end else begin
      init_q <= core_crc_start;
      if (core_crc_start) begin
        running_q <= 1'b1;
        early_term_q <= core_crc_job.early_term;
        carrier_q <= core_crc_job.carrier;
        attempt_q <= core_crc_job.attempt;
        rnti_mask_q <= core_crc_job.rnti_mask;
        rnti_q <= core_crc_job.rnti;
      end else if (done_q) begin
        running_q <= 1'b0;
      end
    end
  end

  // Take the running slot's header one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_prime_q <= '0;
      bcast_q   <= 1'b0;
    end else if (flush) begin
      a_prime_q <= '0;
      bcast_q   <= 1'b0;
    end else if (init_q) begin
      a_prime_q <= header_a_prime_q[run_select_q];
      bcast_q   <= header_bcast_q[run_select_q];
    end
  end

  assign syndrome_init = header_bcast_q[run_select_q] ? '0 :
      ONES_TABLE[header_a_prime_q[run_select_q]];

  // Decode the information leaf chunks
  assign info_read = walk_crc_op_s1.valid && (walk_crc_op_s1.op == OP_LEAF_INFO) &&
      (walk_crc_op_s1.chunk == 3'd0);
  assign info_decode = walk_crc_op_s1.valid && (walk_crc_op_s1.op == OP_LEAF_INFO) &&
      (walk_crc_op_s1.chunk == 3'd1);
  assign info_select = sort_core_select.valid && !crc_core_halt;

  // Look up the bit's syndrome contribution. For a CRC bit the same index
  // gives q = 23 - j, and x^q for q < 24 is the one-hot mask of bit q.
  assign mark = mark_rd_word[8*walk_crc_op_s1.info[2:0]+:8];
  assign pow_index = POW_INDEX_W'(a_prime_q) + POW_INDEX_W'(CRC_W - 1) - POW_INDEX_W'(mark);

  always_comb begin
    for (int r = 0; r < RNTIS; r++) begin
      rnti_bits[r] = rnti_q[r][pow_index[3:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (info_decode) begin
      payload_q <= (mark < a_prime_q);
      parity_q <= bcast_q || (pow_index[4:0] >= 5'(RNTI_W));
      check_bit_q <= pow_index[4:0];
      pow_index_q <= pow_index;
      rnti_bits_q <= rnti_bits;
      mark_q <= mark;
    end
  end

  // Check both candidates of every parent
  for (genvar c = 0; c < CANDS; c++) begin : g_cand
    localparam int PARENT = c / 2;
    localparam logic BIT_VALUE = c[0];
    logic [31:0] syndrome_wide;
    logic check_value;

    assign syndrome_wide = 32'(syndrome_q[PARENT]);
    assign check_value   = syndrome_wide[check_bit_q] ^ BIT_VALUE;

    always_comb begin
      cand_mask[c] = mask_q[PARENT];
      cand_fail[c] = 1'b0;
      if (!payload_q) begin
        if (parity_q) begin
          cand_fail[c] = check_value;
        end else begin
          cand_mask[c] = mask_q[PARENT] & ~(rnti_bits_q ^{RNTIS{check_value}});
          cand_fail[c] = ~|cand_mask[c];
        end
      end
    end
  end

  // Look up the syndrome contribution and the decided bit in time for the path-state copy
  assign delta = pow_index_q[POW_INDEX_W-1] ? '0 : POW_TABLE[pow_index_q[K_W-1:0]];

  always_comb begin
    mark_onehot = '0;
    mark_onehot[mark_q] = 1'b1;
  end

  // Hold the selection for one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= 1'b0;
    end else if (flush) begin
      select_q <= 1'b0;
    end else begin
      select_q <= info_select;
    end
  end

  always_ff @(posedge clk) begin
    if (info_select) begin
      cand_fail_q <= cand_fail;
      select_live_q <= sort_core_select.live;
      select_parent_q <= sort_core_select.parent;
      select_bit_q <= sort_core_select.bit_value;
    end
  end

  // Copy path state one cycle after the select edge, to keep the selection
  // off these wide copies. The next leaf reads them in its chunk 2 at the
  // earliest, and the winner two cycles after the last operation. The masks
  // of the candidates are still those of the selection at the copy.
  always_ff @(posedge clk) begin
    if (init_q) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        syndrome_q[l] <= syndrome_init;
        mask_q[l] <= rnti_mask_q;
        decided_q[l] <= '0;
      end
    end else if (select_q) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        syndrome_q[l] <= syndrome_q[select_parent_q[l]] ^ ({CRC_W{select_bit_q[l]}} & delta);
        mask_q[l] <= cand_mask[{select_parent_q[l], select_bit_q[l]}];
        decided_q[l] <= (decided_q[select_parent_q[l]] & ~mark_onehot) |
            ({K_MAX{select_bit_q[l]}} & mark_onehot);
      end
    end
  end

  // Fail the selected paths in the cycle after the select edge
  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      crc_sort_fail[l] = select_q && select_live_q[l] &&
          cand_fail_q[{select_parent_q[l], select_bit_q[l]}];
    end
  end
  assign crc_core_halt = running_q && early_term_q && !(|sort_crc_live);

  // Pick the winner when the walk ends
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      winner_q <= '0;
      found_q <= 1'b0;
      win_metric_q <= '0;
      win_norm_q <= '0;
    end else if (flush) begin
      winner_q <= '0;
      found_q <= 1'b0;
      win_metric_q <= '0;
      win_norm_q <= '0;
    end else if (walk_crc_end) begin
      winner_q <= winner;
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

  // Form the result
  always_comb begin
    win_bits = '0;
    win_mask = '0;
    for (int l = 0; l < LIST_MAX; l++) begin
      if (winner_q[l]) begin
        win_bits = win_bits | decided_q[l];
        win_mask = win_mask | mask_q[l];
      end
    end
    win_rnti = '0;
    for (int r = RNTIS - 1; r >= 0; r--) begin
      if (win_mask[r]) begin
        win_rnti = RNTI_IDX_W'(r);
      end
    end
  end

  assign rel_sum = REL_SUM_W'(win_metric_q) + (REL_SUM_W'(win_norm_q) << (PM_W - 1));
  assign rel_metric = (rel_sum > REL_SUM_W'(2 ** REL_W - 1)) ? '1 : rel_sum[REL_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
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
    end else if (end_d1_q) begin
      found_r_q <= found_q;
      rnti_index_q <= (found_q && !bcast_q) ? win_rnti : '0;
      rel_metric_q <= found_q ? rel_metric : '0;
      bits_q <= found_q ? win_bits : '0;
    end
  end

  // Pulse done three cycles after the walk ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_d1_q <= 1'b0;
      end_d2_q <= 1'b0;
      done_q   <= 1'b0;
    end else if (flush) begin
      end_d1_q <= 1'b0;
      end_d2_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      end_d1_q <= walk_crc_end && running_q;
      end_d2_q <= end_d1_q;
      done_q   <= end_d2_q;
    end
  end

  // Count cycles from the start handshake
  always_ff @(posedge clk or negedge rst_n) begin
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
