// Decoder tree walk

module tk_walk
  import tk_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   flush,
  input  logic                   core_walk_start,
  input  logic                   fset_core_wr_valid,
  input  logic [4:0]             fset_core_wr_addr,
  input  logic [RECORD_W-1:0]    fset_core_wr_data,
  output tk_op_t                 walk_core_op_s0,
  output tk_op_t                 walk_core_step_s0,
  output tk_op_t                 walk_core_op_s1,
  output logic [3:0]             walk_core_code_log,
  output logic                   walk_core_end,
  output logic                   walk_core_busy
);

  localparam int SLOTS = 2;
  localparam int MAP_WORD_BITS = 64;
  localparam int MAP_FIRST_WORD = 1;
  localparam int LEAF_W = CODE_LOG_MAX;
  localparam int FG_SHORT_MAX = 6;
  localparam int LEAF_INFO_LAST = COST_LEAF_INFO - 1;

  // Set slots
  logic                fill_sel_q;
  logic                run_sel_q;
  logic [3:0]          slot_code_log_q [SLOTS];
  logic [CODE_MAX-1:0] slot_frozen_q   [SLOTS];

  // Walk state
  tk_op_t              op_q;
  tk_op_t              op_d;
  tk_op_t              op_step;
  logic                step_done;
  logic [3:0]          code_log_q;
  logic [LEAF_W-1:0]   leaf_q;
  logic [LEAF_W-1:0]   leaf_next_q;
  logic [K_W-1:0]      info_q;
  logic                frozen_next_q;
  logic                end_q;
  logic                walk_done;
  logic [3:0]          start_code_log;
  tk_set_header_t      header;
  logic                unused_header;

  // Bit of a leaf index at a stage, 0 above the index width
  function automatic logic stage_bit(input logic [LEAF_W-1:0] index, input logic [3:0] stage);
    logic result;
    result = 1'b0;
    for (int s = 0; s < LEAF_W; s++) begin
      if (stage == 4'(s)) result = index[s];
    end
    return result;
  endfunction

  // Last chunk index of an F or G operation
  function automatic logic [2:0] fg_last_chunk(input logic [3:0] stage);
    logic [2:0] result;
    result = 3'd0;
    for (int s = FG_SHORT_MAX + 1; s <= CODE_LOG_MAX; s++) begin
      if (stage == 4'(s)) result = 3'((1 << (s - FG_SHORT_MAX)) - 1);
    end
    return result;
  endfunction

  // First chunk of a new operation
  function automatic tk_op_t new_op(input tk_op_e kind, input logic [3:0] stage, input logic right);
    tk_op_t op;
    op = '0;
    op.valid = 1'b1;
    op.op = kind;
    op.stage = stage;
    op.first = 1'b1;
    op.right = right;
    case (kind)
      OP_F, OP_G: op.last = (fg_last_chunk(stage) == 3'd0);
      OP_LEAF_INFO: op.last = (LEAF_INFO_LAST == 0);
      default: op.last = 1'b1;
    endcase
    return op;
  endfunction

  // Take the code length from the header word
  assign header = tk_set_header_t'(fset_core_wr_data);
  assign unused_header = ^{header.reserved, header.predicted, header.bcast, header.rm_mode,
                           header.k, header.a_prime, header.e};

  // Clamp the stored code length to the built range
  always_comb begin
    start_code_log = slot_code_log_q[fill_sel_q];
    if (start_code_log > 4'(CODE_LOG_MAX)) start_code_log = 4'(CODE_LOG_MAX);
    if (start_code_log < 4'(CODE_LOG_MIN)) start_code_log = 4'(CODE_LOG_MIN);
  end

  // Select slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_sel_q <= 1'b0;
      run_sel_q <= 1'b0;
    end else if (flush) begin
      fill_sel_q <= 1'b0;
      run_sel_q <= 1'b0;
    end else if (core_walk_start) begin
      fill_sel_q <= ~fill_sel_q;
      run_sel_q <= fill_sel_q;
    end
  end

  // Store set header and frozen map
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic slot_wr;

    assign slot_wr = fset_core_wr_valid && (fill_sel_q == 1'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_code_log_q[slot] <= 4'(CODE_LOG_MIN);
      end else if (slot_wr && (fset_core_wr_addr == 5'd0)) begin
        slot_code_log_q[slot] <= header.code_log;
      end
    end

    for (genvar i = 0; i < CODE_MAX; i++) begin : g_bit
      localparam int WORD = MAP_FIRST_WORD + i / MAP_WORD_BITS;
      localparam int BIT = i % MAP_WORD_BITS;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_frozen_q[slot][i] <= 1'b1;
        end else if (slot_wr && (fset_core_wr_addr == 5'(WORD))) begin
          slot_frozen_q[slot][i] <= fset_core_wr_data[BIT];
        end
      end
    end
  end

  // Choose the next operation of a running walk
  always_comb begin
    op_step = op_q;
    step_done = 1'b0;

    if (op_q.valid && !op_q.last) begin
      op_step.chunk = op_q.chunk + 3'd1;
      op_step.first = 1'b0;
      case (op_q.op)
        OP_F, OP_G: op_step.last = (op_step.chunk == fg_last_chunk(op_q.stage));
        OP_LEAF_INFO: op_step.last = (op_step.chunk == 3'(LEAF_INFO_LAST));
        default: op_step.last = 1'b1;
      endcase
    end else if (op_q.valid) begin
      case (op_q.op)
        OP_F, OP_G: begin
          if (op_q.stage == 4'd1) begin
            op_step = new_op(frozen_next_q ? OP_LEAF_FROZEN : OP_LEAF_INFO, 4'd0, leaf_next_q[0]);
            op_step.leaf = leaf_next_q;
            op_step.info = frozen_next_q ? K_W'(0) : info_q;
          end else begin
            op_step = new_op(OP_F, op_q.stage - 4'd1, stage_bit(leaf_next_q, op_q.stage - 4'd1));
          end
        end
        OP_LEAF_FROZEN, OP_LEAF_INFO: begin
          if (!op_q.leaf[0]) begin
            op_step = new_op(OP_G, 4'd1, stage_bit(leaf_q, 4'd1));
          end else if (code_log_q > 4'd1) begin
            op_step = new_op(OP_COMBINE, 4'd1, stage_bit(leaf_q, 4'd1));
          end else begin
            op_step = '0;
            step_done = 1'b1;
          end
        end
        OP_COMBINE: begin
          if (!stage_bit(leaf_q, op_q.stage)) begin
            op_step = new_op(OP_G, op_q.stage + 4'd1, stage_bit(leaf_q, op_q.stage + 4'd1));
          end else if (op_q.stage + 4'd1 < code_log_q) begin
            op_step = new_op(OP_COMBINE, op_q.stage + 4'd1, stage_bit(leaf_q, op_q.stage + 4'd1));
          end else begin
            op_step = '0;
            step_done = 1'b1;
          end
        end
        default: begin
          op_step = '0;
          step_done = 1'b1;
        end
      endcase
    end
  end

  // Start a walk
  assign op_d = core_walk_start ? new_op(OP_F, start_code_log, 1'b0) : op_step;
  assign walk_done = step_done && !core_walk_start;

  // Register the operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= '0;
      end_q <= 1'b0;
    end else if (flush) begin
      op_q <= '0;
      end_q <= 1'b0;
    end else begin
      op_q <= op_d;
      end_q <= walk_done;
    end
  end

  // Track code length, leaves and information count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_log_q <= 4'(CODE_LOG_MIN);
      leaf_q <= '0;
      leaf_next_q <= '0;
      info_q <= '0;
    end else if (flush) begin
      code_log_q <= 4'(CODE_LOG_MIN);
      leaf_q <= '0;
      leaf_next_q <= '0;
      info_q <= '0;
    end else if (core_walk_start) begin
      code_log_q <= start_code_log;
      leaf_q <= '0;
      leaf_next_q <= '0;
      info_q <= '0;
    end else if (op_d.valid && op_d.first && (op_d.op inside {OP_LEAF_FROZEN, OP_LEAF_INFO})) begin
      leaf_q <= leaf_next_q;
      leaf_next_q <= leaf_next_q + LEAF_W'(1);
      if (op_d.op == OP_LEAF_INFO) info_q <= info_q + K_W'(1);
    end
  end

  // Look up the next leaf one cycle ahead. At least one operation separates
  // two leaves, so the registered bit is current when the leaf is issued.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_next_q <= 1'b1;
    end else if (flush) begin
      frozen_next_q <= 1'b1;
    end else begin
      frozen_next_q <= slot_frozen_q[run_sel_q][leaf_next_q];
    end
  end

  assign walk_core_op_s0 = op_d;
  assign walk_core_step_s0 = op_step;
  assign walk_core_op_s1 = op_q;
  assign walk_core_code_log = code_log_q;
  assign walk_core_end = end_q;
  assign walk_core_busy = op_q.valid;

endmodule : tk_walk
