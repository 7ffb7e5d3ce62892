// Path LLR memories and processing elements

module tk_llrpe
  import tk_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic                                   flush,
  input  logic                                   core_llrpe_start,
  input  tk_op_t                                 walk_llrpe_op_s1,
  input  logic [3:0]                             walk_llrpe_code_log,
  input  logic                                   crc_llrpe_halt,
  input  logic                                   rrec_core_wr_valid,
  input  logic [4:0]                             rrec_core_wr_row,
  input  logic [LANES-1:0][LLR_W-1:0]            rrec_core_wr_data,
  input  tk_select_t                             sort_core_select,
  input  logic [LIST_MAX-1:0][PE_PER_PATH-1:0]   psum_llrpe_beta,
  output logic [LIST_MAX-1:0][LLR_W-1:0]         llrpe_sort_alpha
);

  localparam int BUFFERS = 2;
  localparam int ROWS = CODE_MAX / LANES;
  localparam int PE = PE_PER_PATH;
  localparam int PE_LOG = $clog2(PE_PER_PATH);
  localparam int CHUNKS_MAX = (CODE_MAX / 2 > PE) ? CODE_MAX / 2 / PE : 1;
  localparam int STAGES = CODE_LOG_MAX;
  localparam logic signed [LLR_W:0] SUM_HIGH = (LLR_W + 1)'(LLR_MAX);
  localparam logic signed [LLR_W:0] SUM_LOW = -SUM_HIGH;

  typedef logic [LLR_W-1:0] llr_t;
  typedef logic [LIST_W-1:0] slot_t;

  // Chunks of an F or G operation at a stage
  function automatic int fg_chunks(input int stage);
    return (stage <= PE_LOG + 1) ? 1 : (1 << (stage - PE_LOG - 1));
  endfunction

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

  // Path memories, stage s of copy c at index 2^s + i
  logic [CODE_MAX-1:1][LLR_W-1:0] mem_q [LIST_MAX];
  slot_t ptr_q [LIST_MAX][STAGES];

  // Operation decode
  logic  op_fg;
  logic  op_g;
  logic  op_chan;
  logic  op_select;
  logic  wr_en;
  logic [STAGES-1:0] stage_hot;
  logic [CHUNKS_MAX-1:0] chunk_hot;
  logic  unused_inputs;

  // Operands and results
  llr_t  chan_a [PE];
  llr_t  chan_b [PE];
  llr_t  copy_a [LIST_MAX][PE];
  llr_t  copy_b [LIST_MAX][PE];
  slot_t path_ptr [LIST_MAX];
  llr_t  pe_out [LIST_MAX][PE];

  // Decode the operation
  assign op_fg = walk_llrpe_op_s1.valid && (walk_llrpe_op_s1.op inside {OP_F, OP_G});
  assign op_g = (walk_llrpe_op_s1.op == OP_G);
  assign op_chan = (walk_llrpe_op_s1.stage == walk_llrpe_code_log);
  assign op_select = walk_llrpe_op_s1.valid && (walk_llrpe_op_s1.op == OP_LEAF_INFO)
                     && walk_llrpe_op_s1.last;
  assign wr_en = op_fg && !crc_llrpe_halt;
  assign unused_inputs = ^{walk_llrpe_op_s1.first, walk_llrpe_op_s1.right, walk_llrpe_op_s1.leaf,
                           walk_llrpe_op_s1.info, sort_core_select.valid, sort_core_select.live,
                           sort_core_select.bit_value};

  always_comb begin
    for (int s = 0; s < STAGES; s++) stage_hot[s] = (walk_llrpe_op_s1.stage == 4'(s + 1));
    for (int c = 0; c < CHUNKS_MAX; c++) chunk_hot[c] = (walk_llrpe_op_s1.chunk == 3'(c));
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

  // Fill the channel buffer
  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        if (rrec_core_wr_valid && (buf_fill_q == 1'(b)) && (rrec_core_wr_row == 5'(r))) begin
          chan_q[b][LANES * r +: LANES] <= rrec_core_wr_data;
        end
      end
    end
  end

  // Read channel operands. Stage n is the whole buffer, which puts the second operand at 2^(n-1) + i.
  always_comb begin
    for (int j = 0; j < PE; j++) begin
      chan_a[j] = '0;
      chan_b[j] = '0;
      for (int c = 0; c < CHUNKS_MAX; c++) begin
        if (PE * c + j < CODE_MAX / 2) begin
          if (chunk_hot[c]) chan_a[j] |= chan_q[buf_run_q][PE * c + j];
        end
      end
      for (int n = CODE_LOG_MIN; n <= CODE_LOG_MAX; n++) begin
        for (int c = 0; c < fg_chunks(n); c++) begin
          if (PE * c + j < (1 << (n - 1))) begin
            if (stage_hot[n-1] && chunk_hot[c]) chan_b[j] |= chan_q[buf_run_q][(1 << (n - 1)) + PE * c + j];
          end
        end
      end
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
              if (stage_hot[s-1] && chunk_hot[c]) begin
                copy_a[p][j] |= mem_q[p][(1 << s) + PE * c + j];
                copy_b[p][j] |= mem_q[p][(1 << s) + (1 << (s - 1)) + PE * c + j];
              end
            end
          end
        end
      end
    end
  end

  // Write stage s-1 of every own copy
  always_ff @(posedge clk) begin
    for (int l = 0; l < LIST_MAX; l++) begin
      for (int s = 1; s <= STAGES; s++) begin
        for (int i = 0; i < (1 << (s - 1)); i++) begin
          if (wr_en && stage_hot[s-1] && chunk_hot[i >> PE_LOG]) begin
            mem_q[l][(1 << (s - 1)) + i] <= pe_out[l][i & (PE - 1)];
          end
        end
      end
    end
  end

  // Compute every path
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_path
    llr_t a [PE];
    llr_t b [PE];

    always_comb begin
      path_ptr[l] = slot_t'(l);
      for (int s = 1; s < STAGES; s++) begin
        if (stage_hot[s-1]) path_ptr[l] = ptr_q[l][s];
      end
    end

    always_comb begin
      for (int j = 0; j < PE; j++) begin
        a[j] = chan_a[j];
        b[j] = chan_b[j];
        if (!op_chan) begin
          a[j] = copy_a[path_ptr[l]][j];
          b[j] = copy_b[path_ptr[l]][j];
        end
      end
    end

    for (genvar j = 0; j < PE; j++) begin : g_pe
      llr_t f_out;
      llr_t g_add;
      llr_t g_sub;

      assign f_out = pe_f(a[j], b[j]);
      assign g_add = saturate($signed({b[j][LLR_W-1], b[j]}) + $signed({a[j][LLR_W-1], a[j]}));
      assign g_sub = saturate($signed({b[j][LLR_W-1], b[j]}) - $signed({a[j][LLR_W-1], a[j]}));
      assign pe_out[l][j] = !op_g ? f_out : (psum_llrpe_beta[l][j] ? g_sub : g_add);
    end

    // Update pointers. A selection copies every pointer of the parent.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int s = 0; s < STAGES; s++) ptr_q[l][s] <= slot_t'(l);
      end else if (flush || core_llrpe_start) begin
        for (int s = 0; s < STAGES; s++) ptr_q[l][s] <= slot_t'(l);
      end else if (!crc_llrpe_halt) begin
        if (op_select) begin
          for (int s = 0; s < STAGES; s++) ptr_q[l][s] <= ptr_q[sort_core_select.parent[l]][s];
        end else if (op_fg) begin
          for (int s = 0; s < STAGES; s++) begin
            if (stage_hot[s]) ptr_q[l][s] <= slot_t'(l);
          end
        end
      end
    end

    // Read the leaf
    assign llrpe_sort_alpha[l] = mem_q[ptr_q[l][0]][1];
  end

endmodule : tk_llrpe
