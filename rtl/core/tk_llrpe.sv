// Path LLR memories and processing elements

module tk_llrpe
  import tk_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   clk_core,
  input  logic [LIST_MAX-1:0]                    clk_path,
  input  logic                                   rst_n,
  input  logic                                   core_gate_en,
  input  logic [LIST_MAX-1:0]                    core_path_gate_en,
  input  logic [LIST_MAX-1:0]                    core_path_used,
  input  logic                                   core_gate_test,
  input  logic                                   flush,
  input  logic                                   core_llrpe_start,
  input  tk_op_t                                 walk_llrpe_op_s0,
  input  tk_op_t                                 walk_llrpe_step_op_s0,
  input  tk_op_t                                 walk_llrpe_start_op_s0,
  input  logic [CODE_LOG_MAX:0]                  walk_llrpe_step_hot_s0,
  input  logic [3:0]                             walk_llrpe_code_log,
  input  logic                                   crc_llrpe_halt,
  input  logic                                   rrec_core_wr_valid,
  input  logic [4:0]                             rrec_core_wr_row,
  input  logic [LANES-1:0][LLR_W-1:0]            rrec_core_wr_data,
  input  tk_select_t                             sort_core_select,
  input  logic [LIST_MAX-1:0][LIST_MAX-1:0]      sort_core_parent_hot,
  input  logic [LIST_MAX-1:0][PE_PER_PATH-1:0]   psum_llrpe_beta,
  output logic [LIST_MAX-1:0][LLR_W-1:0]         llrpe_sort_alpha,
  output logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] llrpe_core_node_hard,
  output logic [LIST_MAX-1:0][PM_W-1:0]          llrpe_sort_node_pen0,
  output logic [LIST_MAX-1:0][PM_W-1:0]          llrpe_sort_node_pen1,
  output logic [LIST_MAX-1:0][FAST_REL_W-1:0]    llrpe_sort_rel_mag,
  output logic [LIST_MAX-1:0][FAST_REL_W-1:0]    llrpe_sort_rel0_mag,
  output logic [LIST_MAX-1:0][FAST_POS_W-1:0]    llrpe_sort_rel_pos,
  output logic [LIST_MAX-1:0][FAST_POS_W-1:0]    llrpe_sort_rel0_pos
);

  localparam int BUFFERS = 2;
  localparam int ROWS = CODE_MAX / LANES;
  localparam int PE = PE_PER_PATH;
  localparam int PE_LOG = $clog2(PE_PER_PATH);
  localparam int CHUNKS_MAX = (CODE_MAX / 2 > PE) ? CODE_MAX / 2 / PE : 1;
  localparam int STAGES = CODE_LOG_MAX;
  localparam logic signed [LLR_W:0] SUM_HIGH = (LLR_W + 1)'(LLR_MAX);
  localparam logic signed [LLR_W:0] SUM_LOW = -SUM_HIGH;
  localparam int NODE = FAST_SIZE_MAX;

  typedef logic [LLR_W-1:0] llr_t;
  typedef logic [LIST_W-1:0] slot_t;

  // Chunks of an F or G operation at a stage
  function automatic int fg_chunks(input int stage);
    return (stage <= PE_LOG + 1) ? 1 : (1 << (stage - PE_LOG - 1));
  endfunction

  // First of the consecutive part indices of a stage, one part per chunk
  function automatic int part_base(input int stage);
    int base;
    base = 0;
    for (int t = 1; t < stage; t++) base += fg_chunks(t);
    return base;
  endfunction

  localparam int PARTS = part_base(STAGES + 1);
  localparam int CHAN_BASE = part_base(CODE_LOG_MIN);
  localparam int CHAN_PARTS = PARTS - CHAN_BASE;

  // Min-sum f
  function automatic llr_t pe_f(input llr_t a, input llr_t b);
    logic [LLR_W-1:0] mag_a;
    logic [LLR_W-1:0] mag_b;
    logic [LLR_W-1:0] mag;
    mag_a = a[LLR_W-1] ? -a : a;
    mag_b = b[LLR_W-1] ? -b : b;
    mag = (mag_a < mag_b) ? mag_a : mag_b;
    // Clamp the magnitude 128 that only a -128 input can give.
    if (mag > LLR_W'(LLR_MAX)) mag = LLR_W'(LLR_MAX);
    return (a[LLR_W-1] ^ b[LLR_W-1]) ? -mag : mag;
  endfunction

  // Add with a carry in through a parallel-prefix carry network, so the G sum follows the
  // operand read without a rippled carry
  function automatic logic [LLR_W:0] prefix_add(input logic [LLR_W:0] a, input logic [LLR_W:0] b,
                                                input logic carry_in);
    logic [LLR_W:0] generate_bits;
    logic [LLR_W:0] propagate_bits;
    logic [LLR_W:0] next_generate;
    logic [LLR_W:0] next_propagate;
    generate_bits = a & b;
    propagate_bits = a ^ b;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int d = 1; d <= LLR_W; d = d * 2) begin
      next_generate = generate_bits;
      next_propagate = propagate_bits;
      for (int i = d; i <= LLR_W; i++) begin
        next_generate[i] = generate_bits[i] | (propagate_bits[i] & generate_bits[i-d]);
        next_propagate[i] = propagate_bits[i] & propagate_bits[i-d];
      end
      generate_bits = next_generate;
      propagate_bits = next_propagate;
    end
    return (a ^ b) ^ {generate_bits[LLR_W-1:0], carry_in};
  endfunction

  // Saturate a sum to the LLR range
  function automatic llr_t saturate(input logic signed [LLR_W:0] sum);
    if (sum > SUM_HIGH) return SUM_HIGH[LLR_W-1:0];
    if (sum < SUM_LOW) return SUM_LOW[LLR_W-1:0];
    return sum[LLR_W-1:0];
  endfunction

  // Channel buffers
  logic  buf_fill_q;
  logic  buf_run_q;
  logic [CODE_MAX-1:0][LLR_W-1:0] chan_q [BUFFERS];
  logic [LANES-1:0][LLR_W-1:0] chan_wr_data_q;
  logic [BUFFERS-1:0][ROWS-1:0] chan_row_d;
  logic [BUFFERS-1:0][ROWS-1:0] chan_row_wr;

  // Path memories, stage s of copy c at index 2^s + i
  logic [CODE_MAX-1:1][LLR_W-1:0] mem_q [LIST_MAX];
  slot_t ptr_q [LIST_MAX][STAGES];

  // Operation decode of the next cycle
  logic  fg_d;
  logic  from_chan_d;
  logic  step_chan;
  logic  buf_next;
  logic  select_d;
  logic [STAGES-1:0] stage_hot_d;
  logic [STAGES-2:0] step_hot;
  logic [CHUNKS_MAX-1:0] chunk_hot_d;
  logic [PARTS-1:0] part_hot_d;
  logic [BUFFERS-1:0][CHUNKS_MAX-1:0] chan_chunk_hot_d;
  logic [BUFFERS-1:0][CHUNKS_MAX-1:0] chan_upper_hot_d;
  logic [BUFFERS-1:0][CHAN_PARTS-1:0] chan_part_hot_d;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] path_hot_d;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] step_copy_hot;
  logic  unused_inputs;
  logic  op_valid_q;
  logic  decode_load;

  // Registered operation decode
  logic  fg_q;
  logic  g_q;
  logic  select_q;
  logic [STAGES-1:0] stage_hot_q;
  logic [PARTS-1:0] part_hot_q;
  logic [BUFFERS-1:0][CHUNKS_MAX-1:0] chan_chunk_hot_q;
  logic [BUFFERS-1:0][CHUNKS_MAX-1:0] chan_upper_hot_q;
  logic [BUFFERS-1:0][CHAN_PARTS-1:0] chan_part_hot_q;
  logic [1:0][BUFFERS-1:0][CHUNKS_MAX-1:0] chan_chunk_hot_next;
  logic [1:0][BUFFERS-1:0][CHUNKS_MAX-1:0] chan_upper_hot_next;
  logic [1:0][BUFFERS-1:0][CHAN_PARTS-1:0] chan_part_hot_next;
  logic [1:0][PE-1:0] forward_a_next;
  logic [1:0][PE-1:0] forward_b_next;
  logic [PE-1:0] forward_a_d;
  logic [PE-1:0] forward_b_d;
  logic [PE-1:0] forward_a_q;
  logic [PE-1:0] forward_b_q;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] path_hot_q;
  logic  wr_en;
  logic [LIST_MAX-1:0] copy_wr;
  logic [LIST_MAX-1:0] path_select;
  logic  path_hot_load;
  logic [LIST_MAX-1:0][PARTS-1:0] part_wr;
  logic  first_q;
  logic  node_sum_q;
  logic  node_sum_first_q;
  logic  ptr_select;

  // Operands and results
  llr_t  chan_a [PE];
  llr_t  chan_b [PE];
  llr_t  copy_a [LIST_MAX][PE];
  llr_t  copy_b [LIST_MAX][PE];
  llr_t  pe_out [LIST_MAX][PE];
  logic [NODE-1:0][LLR_W-1:0] node_shadow_q [LIST_MAX];
  logic [LIST_MAX-1:0][NODE-1:0][LLR_W-1:0] node_alpha;

  // Decode the next operation
  assign fg_d = walk_llrpe_op_s0.valid && (walk_llrpe_op_s0.op inside {OP_F, OP_G});
  assign select_d = walk_llrpe_op_s0.valid && (walk_llrpe_op_s0.phase == PH_SEL);
  assign unused_inputs = ^{walk_llrpe_op_s0.right, walk_llrpe_op_s0.leaf,
                           walk_llrpe_op_s0.info, walk_llrpe_op_s0.crc, walk_llrpe_op_s0.step,
                           walk_llrpe_step_hot_s0[0], sort_core_select.valid,
                           sort_core_select.live, sort_core_select.parent,
                           sort_core_select.bit_value, sort_core_select.erase,
                           walk_llrpe_step_op_s0.op, walk_llrpe_step_op_s0.phase,
                           walk_llrpe_step_op_s0.step, walk_llrpe_step_op_s0.first,
                           walk_llrpe_step_op_s0.last, walk_llrpe_step_op_s0.right,
                           walk_llrpe_step_op_s0.crc, walk_llrpe_step_op_s0.leaf,
                           walk_llrpe_step_op_s0.info, walk_llrpe_start_op_s0.op,
                           walk_llrpe_start_op_s0.phase, walk_llrpe_start_op_s0.step,
                           walk_llrpe_start_op_s0.first, walk_llrpe_start_op_s0.last,
                           walk_llrpe_start_op_s0.right, walk_llrpe_start_op_s0.crc,
                           walk_llrpe_start_op_s0.leaf, walk_llrpe_start_op_s0.info};

  // Read the channel in the first operation and at the code length that the walk loads with it
  always_comb begin
    step_chan = 1'b0;
    for (int s = CODE_LOG_MIN; s <= STAGES; s++) begin
      step_chan |= walk_llrpe_step_hot_s0[s] && (walk_llrpe_code_log == 4'(s));
    end
  end
  assign from_chan_d = core_llrpe_start || step_chan;
  assign buf_next = core_llrpe_start ? buf_fill_q : buf_run_q;

  always_comb begin
    for (int c = 0; c < CHUNKS_MAX; c++) chunk_hot_d[c] = (walk_llrpe_op_s0.chunk == CHUNK_W'(c));
    for (int s = 1; s <= STAGES; s++) begin
      stage_hot_d[s-1] = (walk_llrpe_op_s0.stage == 4'(s));
      for (int c = 0; c < fg_chunks(s); c++) begin
        part_hot_d[part_base(s) + c] = stage_hot_d[s-1] && chunk_hot_d[c];
      end
    end
    for (int b = 0; b < BUFFERS; b++) begin
      for (int c = 0; c < CHUNKS_MAX; c++) begin
        chan_chunk_hot_d[b][c] = from_chan_d && (buf_next == 1'(b)) && chunk_hot_d[c];
        chan_upper_hot_d[b][c] = chan_chunk_hot_d[b][c]
                                 && (walk_llrpe_op_s0.stage > 4'(CODE_LOG_MIN));
      end
      for (int k = 0; k < CHAN_PARTS; k++) begin
        chan_part_hot_d[b][k] = from_chan_d && (buf_next == 1'(b)) && part_hot_d[CHAN_BASE + k];
      end
    end
  end

  // Load the decode while an operation is in flight and in the cycle after it
  assign decode_load = walk_llrpe_op_s0.valid || op_valid_q;

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      fg_q <= 1'b0;
      g_q <= 1'b0;
      select_q <= 1'b0;
      stage_hot_q <= '0;
      part_hot_q <= '0;
      chan_chunk_hot_q <= '0;
      chan_upper_hot_q <= '0;
      chan_part_hot_q <= '0;
      first_q <= 1'b0;
    end else if (flush) begin
      op_valid_q <= 1'b0;
      fg_q <= 1'b0;
      g_q <= 1'b0;
      select_q <= 1'b0;
      stage_hot_q <= '0;
      part_hot_q <= '0;
      chan_chunk_hot_q <= '0;
      chan_upper_hot_q <= '0;
      chan_part_hot_q <= '0;
      first_q <= 1'b0;
    end else if (decode_load) begin
      op_valid_q <= walk_llrpe_op_s0.valid;
      fg_q <= fg_d;
      g_q <= (walk_llrpe_op_s0.op == OP_G);
      select_q <= select_d;
      stage_hot_q <= stage_hot_d;
      part_hot_q <= part_hot_d;
      chan_chunk_hot_q <= chan_chunk_hot_d;
      chan_upper_hot_q <= chan_upper_hot_d;
      chan_part_hot_q <= chan_part_hot_d;
      first_q <= walk_llrpe_op_s0.first;
    end
  end

  assign wr_en = fg_q && !crc_llrpe_halt;
  assign ptr_select = select_q && !crc_llrpe_halt;

  assign path_hot_load = flush || core_llrpe_start || decode_load;

  // Qualify the path enables with the list size of the job
  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      copy_wr[l] = wr_en && core_path_used[l];
      path_select[l] = ptr_select && core_path_used[l];
      for (int p = 0; p < PARTS; p++) part_wr[l][p] = copy_wr[l] && part_hot_q[p];
    end
  end

  // Select buffers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_fill_q <= 1'b0;
      buf_run_q <= 1'b0;
    end else if (flush) begin
      buf_fill_q <= 1'b0;
      buf_run_q <= 1'b0;
    end else if (core_llrpe_start) begin
      buf_fill_q <= ~buf_fill_q;
      buf_run_q <= buf_fill_q;
    end
  end

  // Register the channel write with the fill select of its send cycle. A start in the send
  // cycle toggles the select, and the row must still land in the buffer it was sent to.
  // The row is decoded before the register, which keeps the compare off the operand reads.
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        chan_row_d[b][r] = rrec_core_wr_valid && (buf_fill_q == 1'(b))
                           && (rrec_core_wr_row == 5'(r));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_row_wr <= '0;
    end else if (rrec_core_wr_valid || (|chan_row_wr)) begin
      chan_row_wr <= chan_row_d;
    end
  end

  // Load the write data in every cycle, because the strobe reaches the port too late for an
  // enable. The register also takes the other core's writes, but a forwarding flag is set only
  // in the cycle after a write of this core.
  always_ff @(posedge clk) begin
    chan_wr_data_q <= rrec_core_wr_data;
  end

  // Fill the channel buffers, one gated row at a time
  for (genvar b = 0; b < BUFFERS; b++) begin : g_chan
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic clk_row;
      logic [LANES-1:0][LLR_W-1:0] row_q;

      tk_clock_gate u_gate_chan (
        .clk(clk),
        .enable(chan_row_wr[b][r]),
        .test_enable(core_gate_test),
        .clk_gated(clk_row)
      );

      always_ff @(posedge clk_row) begin
        if (chan_row_wr[b][r]) row_q <= chan_wr_data_q;
      end

      assign chan_q[b][LANES * r +: LANES] = row_q;
    end
  end

  // Form the channel selects that the decode registers hold after the next core edge, once
  // for the stepped operation and once for the one that a start in this cycle issues (index 1)
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [3:0] stage;
      logic [CHUNK_W-1:0] chunk;
      logic load;
      logic from_chan;
      logic buffer;
      logic upper;
      stage = (k == 1) ? walk_llrpe_start_op_s0.stage : walk_llrpe_step_op_s0.stage;
      chunk = (k == 1) ? walk_llrpe_start_op_s0.chunk : walk_llrpe_step_op_s0.chunk;
      load = ((k == 1) ? walk_llrpe_start_op_s0.valid : walk_llrpe_step_op_s0.valid) || op_valid_q;
      from_chan = (k == 1) || step_chan;
      buffer = (k == 1) ? buf_fill_q : buf_run_q;
      upper = (stage > 4'(CODE_LOG_MIN));
      for (int b = 0; b < BUFFERS; b++) begin
        for (int c = 0; c < CHUNKS_MAX; c++) begin
          if (flush) begin
            chan_chunk_hot_next[k][b][c] = 1'b0;
            chan_upper_hot_next[k][b][c] = 1'b0;
          end else if (load) begin
            chan_chunk_hot_next[k][b][c] = from_chan && (buffer == 1'(b)) && (chunk == CHUNK_W'(c));
            chan_upper_hot_next[k][b][c] = chan_chunk_hot_next[k][b][c] && upper;
          end else begin
            chan_chunk_hot_next[k][b][c] = chan_chunk_hot_q[b][c];
            chan_upper_hot_next[k][b][c] = chan_upper_hot_q[b][c];
          end
        end
        for (int n = CODE_LOG_MIN; n <= STAGES; n++) begin
          for (int c = 0; c < fg_chunks(n); c++) begin
            if (flush) begin
              chan_part_hot_next[k][b][part_base(n) - CHAN_BASE + c] = 1'b0;
            end else if (load) begin
              chan_part_hot_next[k][b][part_base(n) - CHAN_BASE + c] =
                  from_chan && (buffer == 1'(b)) && (stage == 4'(n)) && (chunk == CHUNK_W'(c));
            end else begin
              chan_part_hot_next[k][b][part_base(n) - CHAN_BASE + c] =
                  chan_part_hot_q[b][part_base(n) - CHAN_BASE + c];
            end
          end
        end
      end
    end
  end

  // A row sent in the start cycle is still in the write register when the first F reads it, so
  // a read of the row being written takes the write data instead of the stored row. The test
  // of each lane is made a cycle ahead, from the selects and the row that the registers load at
  // the next edge, so that the row and part selects feed only the operand muxes. The flags load
  // with the decode and are set only by a write in the cycle of that load, so they match the
  // selects and the write register in every F or G.
  always_comb begin
    logic [BUFFERS-1:0][ROWS-1:0] row_hit;

    // Match the write row without its strobe
    for (int b = 0; b < BUFFERS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        row_hit[b][r] = (buf_fill_q == 1'(b)) && (rrec_core_wr_row == 5'(r));
      end
    end

    // Test the rows that each lane selects
    for (int k = 0; k < 2; k++) begin
      for (int j = 0; j < PE; j++) begin
        logic hit_a;
        logic hit_b;
        hit_a = 1'b0;
        hit_b = 1'b0;
        for (int b = 0; b < BUFFERS; b++) begin
          for (int c = 0; c < CHUNKS_MAX; c++) begin
            if (PE * c + j < CODE_MAX / 2) begin
              if ((j < PE / 2) ? chan_chunk_hot_next[k][b][c] : chan_upper_hot_next[k][b][c]) begin
                hit_a |= row_hit[b][(PE * c + j) / LANES];
              end
            end
          end
          for (int n = CODE_LOG_MIN; n <= CODE_LOG_MAX; n++) begin
            for (int c = 0; c < fg_chunks(n); c++) begin
              if (PE * c + j < (1 << (n - 1))) begin
                if (chan_part_hot_next[k][b][part_base(n) - CHAN_BASE + c]) begin
                  hit_b |= row_hit[b][((1 << (n - 1)) + PE * c + j) / LANES];
                end
              end
            end
          end
        end

        // AND the write strobe last, because it comes late from the port
        forward_a_next[k][j] = rrec_core_wr_valid && hit_a;
        forward_b_next[k][j] = rrec_core_wr_valid && hit_b;
      end
    end
  end

  // Let the start strobe, which comes late from the scheduler, only pick the flags
  assign forward_a_d = core_llrpe_start ? forward_a_next[1] : forward_a_next[0];
  assign forward_b_d = core_llrpe_start ? forward_b_next[1] : forward_b_next[0];

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      forward_a_q <= '0;
      forward_b_q <= '0;
    end else if (decode_load || flush) begin
      forward_a_q <= forward_a_d;
      forward_b_q <= forward_b_d;
    end
  end

  // Read channel operands. Stage n is the whole buffer, which puts the second operand at
  // 2^(n-1) + i.
  // Only an operation at the channel stage enables a buffer, and it reads no copy. The upper
  // lanes stay 0 for the shortest code, like every lane above a stage's size, so that the
  // outputs there are 0. At most one select of a lane is set, so a forwarded lane takes the write
  // data in place of the stored row.
  always_comb begin
    for (int j = 0; j < PE; j++) begin
      chan_a[j] = '0;
      chan_b[j] = '0;
      for (int b = 0; b < BUFFERS; b++) begin
        for (int c = 0; c < CHUNKS_MAX; c++) begin
          if (PE * c + j < CODE_MAX / 2) begin
            if ((j < PE / 2) ? chan_chunk_hot_q[b][c] : chan_upper_hot_q[b][c]) begin
              chan_a[j] |= chan_q[b][PE * c + j];
            end
          end
        end
        for (int n = CODE_LOG_MIN; n <= CODE_LOG_MAX; n++) begin
          for (int c = 0; c < fg_chunks(n); c++) begin
            if (PE * c + j < (1 << (n - 1))) begin
              if (chan_part_hot_q[b][part_base(n) - CHAN_BASE + c]) begin
                chan_b[j] |= chan_q[b][(1 << (n - 1)) + PE * c + j];
              end
            end
          end
        end
      end
      if (forward_a_q[j]) chan_a[j] = chan_wr_data_q[j % LANES];
      if (forward_b_q[j]) chan_b[j] = chan_wr_data_q[j % LANES];
    end
  end

  // Read memory operands of every copy
  always_comb begin
    for (int p = 0; p < LIST_MAX; p++) begin
      for (int j = 0; j < PE; j++) begin
        copy_a[p][j] = '0;
        copy_b[p][j] = '0;
        for (int s = 1; s < STAGES; s++) begin
          for (int c = 0; c < fg_chunks(s); c++) begin
            if (PE * c + j < (1 << (s - 1))) begin
              if (part_hot_q[part_base(s) + c]) begin
                copy_a[p][j] |= mem_q[p][(1 << s) + PE * c + j];
                copy_b[p][j] |= mem_q[p][(1 << s) + (1 << (s - 1)) + PE * c + j];
              end
            end
          end
        end
      end
    end
  end

  // Sum the node penalties in the cycle after every F or G chunk, which adds up a Rate-0 node
  // over its parent's chunks before its own read chunks end
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      node_sum_q <= 1'b0;
    end else if (flush) begin
      node_sum_q <= 1'b0;
    end else if (wr_en || node_sum_q) begin
      node_sum_q <= wr_en;
    end
  end

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      node_sum_first_q <= 1'b0;
    end else if (flush) begin
      node_sum_first_q <= 1'b0;
    end else if (wr_en) begin
      node_sum_first_q <= first_q;
    end
  end

  // Decode the next stage of a running walk
  always_comb begin
    for (int s = 1; s < STAGES; s++) step_hot[s-1] = walk_llrpe_step_hot_s0[s];
  end

  // Compute every path
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_path
    llr_t  a [PE];
    llr_t  b [PE];
    llr_t  read_a [PE];
    llr_t  read_b [PE];
    slot_t parent_ptr [STAGES];
    slot_t step_ptr;
    logic [LIST_MAX-1:0] parent_hot;
    logic [LIST_MAX-1:0] own_path_hot_q;
    slot_t own_ptr_q [STAGES];
    logic [NODE-1:0][LLR_W-1:0] own_shadow_q;

    // Look up the copy for the next operation from the pointers after this edge. A stage written
    // now reads the own copy, and the channel stage reads no copy.
    always_comb begin
      step_ptr = (|step_hot) ? '0 : slot_t'(l);
      for (int s = 1; s < STAGES; s++) begin
        if (step_hot[s-1]) step_ptr |= (wr_en && stage_hot_q[s]) ? slot_t'(l) : ptr_q[l][s];
      end
      step_copy_hot[l] = LIST_MAX'(1) << step_ptr;
    end

    // No F or G comes with a selection, so a selected slot reads through the copy that its parent
    // would read. The start handshake and the selection only choose between finished lookups,
    // which keeps them off the stage decode. Keep the parents' OR out of the lookup block, because
    // an always_comb is not woken by the lookups that it writes, those of the other slots included.
    always_comb begin
      parent_hot = '0;
      for (int p = 0; p < LIST_MAX; p++) begin
        if (sort_core_parent_hot[l][p]) parent_hot |= step_copy_hot[p];
      end
      if (flush) begin
        path_hot_d[l] = LIST_MAX'(1) << l;
      end else if (core_llrpe_start || step_chan) begin
        path_hot_d[l] = '0;
      end else if (ptr_select) begin
        path_hot_d[l] = parent_hot;
      end else begin
        path_hot_d[l] = LIST_MAX'(1) << step_ptr;
      end
    end

    // Keep the copy select with the decode on the core clock. It follows the pointers in every
    // cycle of a walk, a halted one included, so the operands never depend on the path gates.
    always_ff @(posedge clk_core or negedge rst_n) begin
      if (!rst_n) begin
        own_path_hot_q <= LIST_MAX'(1) << l;
      end else if (path_hot_load) begin
        own_path_hot_q <= path_hot_d[l];
      end
    end

    assign path_hot_q[l] = own_path_hot_q;

    // Read the operands from the channel or from a copy
    always_comb begin
      for (int j = 0; j < PE; j++) begin
        read_a[j] = '0;
        read_b[j] = '0;
        for (int p = 0; p < LIST_MAX; p++) begin
          if (path_hot_q[l][p]) begin
            read_a[j] |= copy_a[p][j];
            read_b[j] |= copy_b[p][j];
          end
        end
        a[j] = chan_a[j] | read_a[j];
        b[j] = chan_b[j] | read_b[j];
      end
    end

    // Read the node from the own copy's last F or G outputs
    assign node_alpha[l] = node_shadow_q[l];

    // Form g as both b plus a and b plus the inverse of a and one, and let the partial sum pick
    // one after saturation. The partial sum comes late through the pointer reads of tk_psum, so
    // it must not wait for the adder.
    for (genvar j = 0; j < PE; j++) begin : g_pe
      llr_t f_out;
      logic [LLR_W:0] g_plus;
      logic [LLR_W:0] g_minus;
      llr_t g_out;

      assign f_out = pe_f(a[j], b[j]);
      assign g_plus = prefix_add({b[j][LLR_W-1], b[j]}, {a[j][LLR_W-1], a[j]}, 1'b0);
      assign g_minus = prefix_add({b[j][LLR_W-1], b[j]}, ~{a[j][LLR_W-1], a[j]}, 1'b1);
      assign g_out = psum_llrpe_beta[l][j] ? saturate($signed(g_minus))
                                           : saturate($signed(g_plus));
      assign pe_out[l][j] = !g_q ? f_out : g_out;
    end

    // Update pointers. A selection copies every pointer of the parent.
    always_comb begin
      for (int s = 0; s < STAGES; s++) begin
        parent_ptr[s] = '0;
        for (int p = 0; p < LIST_MAX; p++) begin
          if (sort_core_parent_hot[l][p]) parent_ptr[s] |= ptr_q[p][s];
        end
      end
    end

    // Point every slot at itself at the start, so that a slot outside the job is never read
    always_ff @(posedge clk_path[l] or negedge rst_n) begin
      if (!rst_n) begin
        for (int s = 0; s < STAGES; s++) own_ptr_q[s] <= slot_t'(l);
      end else if (flush || core_llrpe_start) begin
        for (int s = 0; s < STAGES; s++) own_ptr_q[s] <= slot_t'(l);
      end else if (path_select[l]) begin
        for (int s = 0; s < STAGES; s++) own_ptr_q[s] <= parent_ptr[s];
      end else if (copy_wr[l]) begin
        for (int s = 0; s < STAGES; s++) begin
          if (stage_hot_q[s]) own_ptr_q[s] <= slot_t'(l);
        end
      end
    end

    assign ptr_q[l] = own_ptr_q;

    // Write stage s-1 of the own copy, one group per chunk. A group too small to gate stays on
    // the path clock.
    for (genvar s = 1; s <= STAGES; s++) begin : g_stage
      for (genvar c = 0; c < fg_chunks(s); c++) begin : g_chunk
        localparam int PART = part_base(s) + c;
        localparam int WIDTH = ((1 << (s - 1)) < PE) ? (1 << (s - 1)) : PE;
        localparam int BASE = (1 << (s - 1)) + PE * c;
        logic clk_part;
        logic [WIDTH-1:0][LLR_W-1:0] part_q;

        if (WIDTH * LLR_W >= GATE_GROUP_MIN) begin : g_gated
          tk_clock_gate u_gate_llr (
            .clk(clk_path[l]),
            .enable(part_wr[l][PART]),
            .test_enable(core_gate_test),
            .clk_gated(clk_part)
          );
        end else begin : g_path_clock
          assign clk_part = clk_path[l];
        end

        always_ff @(posedge clk_part) begin
          if (part_wr[l][PART]) begin
            for (int i = 0; i < WIDTH; i++) part_q[i] <= pe_out[l][i];
          end
        end

        assign mem_q[l][BASE +: WIDTH] = part_q;
      end
    end

    // Keep the last F or G outputs of the own copy beside the memory. They are the LLRs of a
    // fast node in the cycle after its parent's F or G, so the node operands are formed from
    // these flops instead of through the wide memory read. Lanes above the stage size are 0.
    always_ff @(posedge clk_path[l]) begin
      if (copy_wr[l]) begin
        for (int j = 0; j < NODE; j++) own_shadow_q[j] <= pe_out[l][j];
      end
    end

    assign node_shadow_q[l] = own_shadow_q;

    // Read the leaf from the own copy, which the F or G just before every leaf wrote
    assign llrpe_sort_alpha[l] = mem_q[l][1];
  end

  tk_llrpe_node u_node (
    .clk(clk),
    .clk_core(clk_core),
    .clk_path(clk_path),
    .rst_n(rst_n),
    .flush(flush),
    .core_gate_en(core_gate_en),
    .core_path_gate_en(core_path_gate_en),
    .core_path_used(core_path_used),
    .decode_load(decode_load),
    .walk_llrpe_op_s0(walk_llrpe_op_s0),
    .crc_llrpe_halt(crc_llrpe_halt),
    .select_apply(ptr_select),
    .node_sum(node_sum_q),
    .node_sum_first(node_sum_first_q),
    .sort_core_parent_hot(sort_core_parent_hot),
    .node_alpha(node_alpha),
    .llrpe_core_node_hard(llrpe_core_node_hard),
    .llrpe_sort_node_pen0(llrpe_sort_node_pen0),
    .llrpe_sort_node_pen1(llrpe_sort_node_pen1),
    .llrpe_sort_rel_mag(llrpe_sort_rel_mag),
    .llrpe_sort_rel0_mag(llrpe_sort_rel0_mag),
    .llrpe_sort_rel_pos(llrpe_sort_rel_pos),
    .llrpe_sort_rel0_pos(llrpe_sort_rel0_pos)
  );

endmodule : tk_llrpe
