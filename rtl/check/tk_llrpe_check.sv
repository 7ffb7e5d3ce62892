// LLR processing checks

module tk_llrpe_check
  import tk_pkg::*;
#(
  localparam int CHUNKS = (CODE_MAX / 2 > PE_PER_PATH) ? CODE_MAX / 2 / PE_PER_PATH : 1,
  localparam int ROWS = CODE_MAX / LANES,
  localparam int PE_LOG = $clog2(PE_PER_PATH),
  localparam int PARTS = (CODE_LOG_MAX <= PE_LOG + 1) ? CODE_LOG_MAX
                                                       : PE_LOG + (1 << (CODE_LOG_MAX - PE_LOG)) - 1,
  localparam int CHAN_PARTS = PARTS - CODE_LOG_MIN + 1
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 flush,
  input logic                                 core_gate_en,
  input logic [LIST_MAX-1:0]                  core_path_gate_en,
  input logic [LIST_MAX-1:0]                  core_path_used,
  input logic                                 core_llrpe_start,
  input tk_op_t                               walk_llrpe_op_s0,
  input logic [3:0]                           walk_llrpe_code_log,
  input logic                                 crc_llrpe_halt,
  input logic                                 rrec_core_wr_valid,
  input logic [4:0]                           rrec_core_wr_row,
  input logic [LANES-1:0][LLR_W-1:0]          rrec_core_wr_data,
  input tk_select_t                           sort_core_select,
  input logic [LIST_MAX-1:0][LIST_MAX-1:0]    sort_core_parent_hot,
  input logic [LIST_MAX-1:0][LLR_W-1:0]       llrpe_sort_alpha,
  input logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] llrpe_core_node_hard,
  input logic [LIST_MAX-1:0][PM_W-1:0]        llrpe_sort_node_pen0,
  input logic [LIST_MAX-1:0][PM_W-1:0]        llrpe_sort_node_pen1,
  input logic [LIST_MAX-1:0][FAST_REL_W-1:0]  llrpe_sort_rel_mag,
  input logic [LIST_MAX-1:0][FAST_REL_W-1:0]  llrpe_sort_rel0_mag,
  input logic [LIST_MAX-1:0][FAST_POS_W-1:0]  llrpe_sort_rel_pos,
  input logic [LIST_MAX-1:0][FAST_POS_W-1:0]  llrpe_sort_rel0_pos,
  input logic [CODE_MAX-1:1][LLR_W-1:0]       mem_q [LIST_MAX],
  input logic [LIST_W-1:0]                    ptr_q [LIST_MAX][CODE_LOG_MAX],
  input logic [LLR_W-1:0]                     pe_out [LIST_MAX][PE_PER_PATH],
  input logic                                 fg_q,
  input logic                                 g_q,
  input logic [1:0][CHUNKS-1:0]               chan_chunk_hot_q,
  input logic [1:0][CHUNKS-1:0]               chan_upper_hot_q,
  input logic [1:0][CHAN_PARTS-1:0]           chan_part_hot_q,
  input logic                                 select_q,
  input logic [CODE_LOG_MAX-1:0]              stage_hot_q,
  input logic [LIST_MAX-1:0][LIST_MAX-1:0]    path_hot_q,
  input logic                                 wr_en,
  input logic                                 op_valid_q,
  input logic                                 decode_load,
  input logic                                 node_sum_q,
  input logic [PARTS-1:0]                     part_hot_q,
  input logic                                 buf_fill_q,
  input logic                                 buf_run_q,
  input logic [1:0][ROWS-1:0]                 chan_row_wr,
  input logic [PE_PER_PATH-1:0]               forward_a_q,
  input logic [PE_PER_PATH-1:0]               forward_b_q,
  input logic [LLR_W-1:0]                     chan_a [PE_PER_PATH],
  input logic [LLR_W-1:0]                     chan_b [PE_PER_PATH],
  input logic [LIST_MAX-1:0]                  copy_wr,
  input logic [LIST_MAX-1:0]                  path_select,
  input logic                                 path_hot_load,
  input logic [LIST_MAX-1:0][PARTS-1:0]       part_wr
);

  localparam int ROW_CODES = 32;
  localparam logic [LLR_W-1:0] LLR_MIN_CODE = LLR_W'(1 << (LLR_W - 1));

  tk_op_t op;
  logic   armed_q = 1'b0;
  logic   fg_write_q;
  logic [CODE_LOG_MAX-1:0] fg_stage_q;
  logic   op_fg;
  logic   op_leaf;
  logic   op_select;
  logic   op_fast;
  logic   op_order;
  logic   select_valid;
  logic [CODE_LOG_MAX-1:0] stage_hot;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] path_hot;

  logic unused_op;

  // Arm the checks after reset. The flag keeps rst_n off the synchronous side.
  // The flag starts at 0, because a run from a random state whose reset input is already
  // low gives no falling edge, and its flip-flops take their reset values only at the
  // first clock edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed_q <= 1'b0;
    else armed_q <= 1'b1;
  end

  // Follow the operation of the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) op <= '0;
    else if (flush) op <= '0;
    else op <= walk_llrpe_op_s0;
  end

  assign op_fg = op.valid && (op.op inside {OP_F, OP_G});
  assign unused_op = ^{op.last, op.right, op.leaf, op.info, op.crc, sort_core_select.live,
                       sort_core_select.bit_value, sort_core_select.erase};
  assign select_valid = sort_core_select.valid;
  assign op_leaf = op.valid && (op.op inside {OP_LEAF_FROZEN, OP_LEAF_INFO});
  assign op_select = op.valid && (op.phase == PH_SEL);
  assign op_fast = op.valid && (op.op inside {OP_RATE0, OP_REP, OP_RATE1, OP_SPC});
  assign op_order = op.valid && (op.op inside {OP_RATE1, OP_SPC});

  // Decode the operation and pointers again from the current state
  always_comb begin
    for (int s = 0; s < CODE_LOG_MAX; s++) stage_hot[s] = (op.stage == 4'(s + 1));
    for (int l = 0; l < LIST_MAX; l++) begin
      path_hot[l] = LIST_MAX'(1) << l;
      for (int s = 1; s < CODE_LOG_MAX; s++) begin
        if (op.stage == 4'(s)) path_hot[l] = LIST_MAX'(1) << ptr_q[l][s];
      end
      if (op.stage == walk_llrpe_code_log) path_hot[l] = '0;
    end
  end

  // Check the registered decode
  a_decode_fg: assert property (@(posedge clk) disable iff (!armed_q)
    fg_q == op_fg);

  a_decode_g: assert property (@(posedge clk) disable iff (!armed_q)
    op_fg |-> (g_q == (op.op == OP_G)));

  a_decode_stage: assert property (@(posedge clk) disable iff (!armed_q)
    op.valid |-> (stage_hot_q == stage_hot));

  a_decode_chan: assert property (@(posedge clk) disable iff (!armed_q)
    op_fg |-> ($onehot0(chan_chunk_hot_q)
               && ((|chan_chunk_hot_q) == (op.stage == walk_llrpe_code_log))));

  a_decode_select: assert property (@(posedge clk) disable iff (!armed_q)
    select_q == op_select);

  // Leave out a slot outside the job, whose pointers stay put while its copy select follows
  // the parent the sorter names
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_path_copy
    a_path_copy: assert property (@(posedge clk) disable iff (!armed_q)
      (op.valid && core_path_used[l]) |-> (path_hot_q[l] == path_hot[l]));
  end

  // Remember the stage read by the last F or G write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fg_write_q <= 1'b0;
      fg_stage_q <= '0;
    end else begin
      fg_write_q <= wr_en && !flush && !core_llrpe_start;
      if (wr_en) fg_stage_q <= stage_hot_q;
    end
  end

  // Check that no other slot points at a copy just written
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_slot
    for (genvar s = 0; s < CODE_LOG_MAX; s++) begin : g_stage
      for (genvar c = 0; c < LIST_MAX; c++) begin : g_copy
        if (l != c) begin : g_other
          a_ptr_private: assert property (@(posedge clk) disable iff (!armed_q)
            (fg_write_q && fg_stage_q[s]) |-> (ptr_q[l][s] != LIST_W'(c)));
        end
      end
    end

    for (genvar j = 0; j < PE_PER_PATH; j++) begin : g_pe
      a_pe_range: assert property (@(posedge clk) disable iff (!armed_q)
        (wr_en && core_path_used[l]) |-> (pe_out[l][j] != LLR_MIN_CODE));

      // Lanes above the size of the written stage give 0, which the node operands rely on
      a_pe_upper_zero: assert property (@(posedge clk) disable iff (!armed_q)
        (wr_en && core_path_used[l] && (j >= (1 << (int'(op.stage) - 1))))
        |-> (pe_out[l][j] == '0));
    end
  end

  // Check the selection timing
  a_select_slot: assert property (@(posedge clk) disable iff (!armed_q)
    select_valid |-> op_select);

  a_select_given: assert property (@(posedge clk) disable iff (!armed_q)
    (op_select && !crc_llrpe_halt) |-> select_valid);

  // Check channel writes and leaf reads
  if (ROWS < ROW_CODES) begin : g_rows
    a_row_range: assert property (@(posedge clk) disable iff (!armed_q)
      rrec_core_wr_valid |-> (rrec_core_wr_row < 5'(ROWS)));
  end else begin : g_all_rows
    logic unused_row;
    assign unused_row = ^{rrec_core_wr_valid, rrec_core_wr_row};
  end

  // A slot outside the job keeps what an earlier job left, or nothing after reset
  for (genvar l = 0; l < LIST_MAX; l++) begin : g_alpha
    a_alpha_known: assert property (@(posedge clk) disable iff (!armed_q)
      (op_leaf && !crc_llrpe_halt && core_path_used[l]) |-> !$isunknown(llrpe_sort_alpha[l]));
  end

  // Read the node through each slot's pointer
  logic [LIST_W-1:0] node_ptr [LIST_MAX];

  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      node_ptr[l] = LIST_W'(l);
      for (int s = 1; s < CODE_LOG_MAX; s++) begin
        if (op.stage == 4'(s)) node_ptr[l] = ptr_q[l][s];
      end
    end
  end

`ifndef FORMAL
  // Form the expected node operands from the LLRs that each slot reads through its pointer, and
  // move them at every selection as path state. A halt ends the comparison until the next start.
  localparam int NODE = FAST_SIZE_MAX;

  logic halted_q;
  logic [NODE-1:0] hard_q [LIST_MAX];
  logic [PM_W-1:0] pen0_q [LIST_MAX];
  logic [PM_W-1:0] pen1_q [LIST_MAX];
  logic [FAST_REL_W-1:0] order_mag_q [LIST_MAX][NODE];
  logic [FAST_POS_W-1:0] order_pos_q [LIST_MAX][NODE];
  int size_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b1;
    end else if (flush) begin
      halted_q <= 1'b1;
    end else if (core_llrpe_start) begin
      halted_q <= 1'b0;
    end else if (crc_llrpe_halt) begin
      halted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (op_fast && (op.phase == PH_READ) && !crc_llrpe_halt) begin
      automatic int size = (int'(op.stage) < FAST_STAGE_MAX) ? (1 << op.stage) : NODE;
      size_q <= size;
      for (int l = 0; l < LIST_MAX; l++) begin
        automatic logic [LLR_W-1:0] alpha [NODE];
        automatic int mag [NODE];
        automatic int sum0 = op.first ? 0 : int'(pen0_q[l]);
        automatic int sum1 = 0;
        for (int i = 0; i < NODE; i++) begin
          alpha[i] = '0;
          if (i < size) begin
            alpha[i] = mem_q[node_ptr[l]][(1 << op.stage) + NODE * int'(op.chunk) + i];
          end
          mag[i] = alpha[i][LLR_W-1] ? -int'($signed(alpha[i])) : int'(alpha[i]);
          hard_q[l][i] <= alpha[i][LLR_W-1];
          if (alpha[i][LLR_W-1]) sum0 += mag[i];
          else sum1 += mag[i];
        end
        pen0_q[l] <= (sum0 > PM_MAX) ? PM_W'(PM_MAX) : PM_W'(sum0);
        pen1_q[l] <= (sum1 > PM_MAX) ? PM_W'(PM_MAX) : PM_W'(sum1);

        // Rank every position by magnitude, the lower position first on a tie
        for (int i = 0; i < size; i++) begin
          automatic int rank = 0;
          for (int j = 0; j < size; j++) begin
            if ((mag[j] < mag[i]) || ((mag[j] == mag[i]) && (j < i))) rank++;
          end
          order_mag_q[l][rank] <= FAST_REL_W'(mag[i]);
          order_pos_q[l][rank] <= FAST_POS_W'(i);
        end
      end
    end else if (select_valid) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        hard_q[l] <= hard_q[sort_core_select.parent[l]];
        pen0_q[l] <= pen0_q[sort_core_select.parent[l]];
        pen1_q[l] <= pen1_q[sort_core_select.parent[l]];
        order_mag_q[l] <= order_mag_q[sort_core_select.parent[l]];
        order_pos_q[l] <= order_pos_q[sort_core_select.parent[l]];
      end
    end
  end

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_node
    // The F or G just before a fast node wrote its LLRs into the own copy, unless a halt stopped it
    a_node_own_copy: assert property (@(posedge clk) disable iff (!armed_q || halted_q)
      (op_fast && (op.phase == PH_READ)) |-> (node_ptr[l] == LIST_W'(l)));

    // So did the F or G just before a leaf
    a_leaf_own_copy: assert property (@(posedge clk) disable iff (!armed_q || halted_q)
      op_leaf |-> ((ptr_q[l][0] == LIST_W'(l))
                   && (!core_path_used[l] || (llrpe_sort_alpha[l] == mem_q[ptr_q[l][0]][1]))));

    a_node_hard: assert property (@(posedge clk) disable iff (!armed_q || halted_q || !core_path_used[l])
      (op_fast && (op.op != OP_RATE0) && (op.phase != PH_READ))
      |-> (llrpe_core_node_hard[l] == hard_q[l]));

    a_node_pen: assert property (@(posedge clk) disable iff (!armed_q || halted_q || !core_path_used[l])
      (op.valid && (op.op == OP_REP) && (op.phase != PH_READ))
      |-> ((llrpe_sort_node_pen0[l] == pen0_q[l]) && (llrpe_sort_node_pen1[l] == pen1_q[l])));

    a_node_rate0: assert property (@(posedge clk) disable iff (!armed_q || halted_q || !core_path_used[l])
      (op.valid && (op.op == OP_RATE0) && (op.phase == PH_COMMIT))
      |-> (llrpe_sort_node_pen0[l] == pen0_q[l]));

    a_node_rel: assert property (@(posedge clk) disable iff (!armed_q || halted_q || !core_path_used[l])
      (op_order && (op.phase == PH_CAND) && (int'(op.step) < size_q))
      |-> ((llrpe_sort_rel_mag[l] == order_mag_q[l][FAST_POS_W'(op.step)])
           && (llrpe_sort_rel_pos[l] == order_pos_q[l][FAST_POS_W'(op.step)])));

    a_node_rel0: assert property (@(posedge clk) disable iff (!armed_q || halted_q || !core_path_used[l])
      (op_order && (op.chunk > CHUNK_W'(1)))
      |-> ((llrpe_sort_rel0_mag[l] == order_mag_q[l][0])
           && (llrpe_sort_rel0_pos[l] == order_pos_q[l][0])));
  end
`else
  logic unused_node;

  assign unused_node = ^{llrpe_core_node_hard, llrpe_sort_node_pen0, llrpe_sort_node_pen1,
                         llrpe_sort_rel_mag, llrpe_sort_rel0_mag, llrpe_sort_rel_pos,
                         llrpe_sort_rel0_pos, mem_q[0], sort_core_select.parent, node_ptr[0],
                         op, op_fast, op_order};
`endif

  // Check the gate enables. A write group's gate takes the group's enable, the path clock l
  // carries every enable of slot l and the core clock the decode.
  logic [LIST_MAX-1:0] path_write;

  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      path_write[l] = flush || core_llrpe_start
                      || (core_path_used[l] && !crc_llrpe_halt
                          && (fg_q || select_q));
    end
  end

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_gate
    for (genvar p = 0; p < PARTS; p++) begin : g_part
      a_gate_llr: assert property (@(posedge clk) disable iff (!armed_q)
        (fg_q && !crc_llrpe_halt && core_path_used[l] && part_hot_q[p]) |-> part_wr[l][p]);
    end

    a_gate_path: assert property (@(posedge clk) disable iff (!armed_q)
      (path_write[l] || copy_wr[l] || path_select[l] || (|part_wr[l])) |-> core_path_gate_en[l]);

    // Only the start handshake and a flush write a slot outside the job
    a_path_unused: assert property (@(posedge clk) disable iff (!armed_q)
      (!core_path_used[l] && !core_llrpe_start && !flush)
      |-> !(copy_wr[l] || path_select[l] || (|part_wr[l])));

    a_path_halted: assert property (@(posedge clk) disable iff (!armed_q)
      (crc_llrpe_halt && !core_llrpe_start && !flush)
      |-> !(copy_wr[l] || path_select[l] || (|part_wr[l])));

    a_parent_used: assert property (@(posedge clk) disable iff (!armed_q)
      (select_q && !crc_llrpe_halt && core_path_used[l])
      |-> ((sort_core_parent_hot[l] & ~core_path_used) == '0));
  end

  a_gate_core: assert property (@(posedge clk) disable iff (!armed_q)
    (flush || decode_load || path_hot_load || wr_en || node_sum_q || op_valid_q) |-> core_gate_en);

  a_gate_start: assert property (@(posedge clk) disable iff (!armed_q)
    (flush || core_llrpe_start) |-> (core_gate_en && (&core_path_gate_en)));

  // Check that the registered channel write keeps the fill select of its send cycle
  a_chan_write: assert property (@(posedge clk) disable iff (!armed_q)
    rrec_core_wr_valid
    |=> (chan_row_wr[$past(buf_fill_q)][$past(rrec_core_wr_row)] && $onehot(chan_row_wr)));

  a_chan_idle: assert property (@(posedge clk) disable iff (!armed_q)
    !rrec_core_wr_valid |=> (chan_row_wr == '0));

  // Number the chunks and parts of each stage as the unit does
  localparam int CHAN_BASE = PARTS - CHAN_PARTS;

  function automatic int fg_chunks(input int stage);
    return (stage <= PE_LOG + 1) ? 1 : (1 << (stage - PE_LOG - 1));
  endfunction

  function automatic int part_base(input int stage);
    int base;
    base = 0;
    for (int t = 1; t < stage; t++) base += fg_chunks(t);
    return base;
  endfunction

  // Decide for each lane whether its selected channel row is the one in the write register
  logic [PE_PER_PATH-1:0] forward_a;
  logic [PE_PER_PATH-1:0] forward_b;

  always_comb begin
    for (int j = 0; j < PE_PER_PATH; j++) begin
      forward_a[j] = 1'b0;
      forward_b[j] = 1'b0;
      for (int b = 0; b < 2; b++) begin
        for (int c = 0; c < CHUNKS; c++) begin
          if (PE_PER_PATH * c + j < CODE_MAX / 2) begin
            if ((j < PE_PER_PATH / 2) ? chan_chunk_hot_q[b][c] : chan_upper_hot_q[b][c]) begin
              forward_a[j] |= chan_row_wr[b][(PE_PER_PATH * c + j) / LANES];
            end
          end
        end
        for (int n = CODE_LOG_MIN; n <= CODE_LOG_MAX; n++) begin
          for (int c = 0; c < fg_chunks(n); c++) begin
            if (PE_PER_PATH * c + j < (1 << (n - 1))) begin
              if (chan_part_hot_q[b][part_base(n) - CHAN_BASE + c]) begin
                forward_b[j] |= chan_row_wr[b][((1 << (n - 1)) + PE_PER_PATH * c + j) / LANES];
              end
            end
          end
        end
      end
    end
  end

  // Check the forwarding flags, which are loaded a cycle ahead of the selects they follow
  for (genvar j = 0; j < PE_PER_PATH; j++) begin : g_chan_forward
    a_chan_forward: assert property (@(posedge clk) disable iff (!armed_q)
      (op_fg && (op.stage == walk_llrpe_code_log))
      |-> ((forward_a_q[j] == forward_a[j]) && (forward_b_q[j] == forward_b[j])));
  end

  // A set flag replaces the operand whatever the selects, so it must be clear at any other stage
  a_chan_forward_off: assert property (@(posedge clk) disable iff (!armed_q)
    (op_fg && (op.stage != walk_llrpe_code_log)) |-> ((forward_a_q == '0) && (forward_b_q == '0)));

  // The write register loads in every cycle, so a set flag must follow a decode load that saw a
  // write of this core
  a_chan_forward_write: assert property (@(posedge clk) disable iff (!armed_q)
    ((forward_a_q != '0) || (forward_b_q != '0))
    |-> $past(decode_load && !flush && rrec_core_wr_valid));

`ifndef FORMAL
  // Keep the channel buffers as written at the send cycle, and check that the F and G at the
  // channel stage read them, a row sent in the start cycle included
  logic [CODE_MAX-1:0][LLR_W-1:0] chan_model_q [2];

  always_ff @(posedge clk) begin
    if (rrec_core_wr_valid) chan_model_q[buf_fill_q][LANES * rrec_core_wr_row +: LANES] <= rrec_core_wr_data;
  end

  for (genvar j = 0; j < PE_PER_PATH; j++) begin : g_chan_read
    logic [LLR_W-1:0] expected_a;
    logic [LLR_W-1:0] expected_b;

    always_comb begin
      automatic int half = 1 << (int'(walk_llrpe_code_log) - 1);
      automatic int index = PE_PER_PATH * int'(op.chunk) + j;
      expected_a = '0;
      expected_b = '0;
      if ((index < half) && (half <= CODE_MAX / 2)) begin
        expected_a = chan_model_q[buf_run_q][index];
        expected_b = chan_model_q[buf_run_q][half + index];
      end
    end

    a_chan_read: assert property (@(posedge clk) disable iff (!armed_q)
      (op_fg && (op.stage == walk_llrpe_code_log))
      |-> ((chan_a[j] == expected_a) && (chan_b[j] == expected_b)));
  end
`else
  logic unused_model;

  assign unused_model = ^{rrec_core_wr_data, buf_run_q, chan_a[0], chan_b[0]};
`endif

endmodule : tk_llrpe_check

bind tk_llrpe tk_llrpe_check u_llrpe_check (
  .clk(clk),
  .rst_n(rst_n),
  .flush(flush),
  .core_gate_en(core_gate_en),
  .core_path_gate_en(core_path_gate_en),
  .core_path_used(core_path_used),
  .core_llrpe_start(core_llrpe_start),
  .walk_llrpe_op_s0(walk_llrpe_op_s0),
  .walk_llrpe_code_log(walk_llrpe_code_log),
  .crc_llrpe_halt(crc_llrpe_halt),
  .rrec_core_wr_valid(rrec_core_wr_valid),
  .rrec_core_wr_row(rrec_core_wr_row),
  .rrec_core_wr_data(rrec_core_wr_data),
  .sort_core_select(sort_core_select),
  .sort_core_parent_hot(sort_core_parent_hot),
  .llrpe_sort_alpha(llrpe_sort_alpha),
  .llrpe_core_node_hard(llrpe_core_node_hard),
  .llrpe_sort_node_pen0(llrpe_sort_node_pen0),
  .llrpe_sort_node_pen1(llrpe_sort_node_pen1),
  .llrpe_sort_rel_mag(llrpe_sort_rel_mag),
  .llrpe_sort_rel0_mag(llrpe_sort_rel0_mag),
  .llrpe_sort_rel_pos(llrpe_sort_rel_pos),
  .llrpe_sort_rel0_pos(llrpe_sort_rel0_pos),
  .mem_q(mem_q),
  .ptr_q(ptr_q),
  .pe_out(pe_out),
  .fg_q(fg_q),
  .g_q(g_q),
  .chan_chunk_hot_q(chan_chunk_hot_q),
  .chan_upper_hot_q(chan_upper_hot_q),
  .chan_part_hot_q(chan_part_hot_q),
  .select_q(select_q),
  .stage_hot_q(stage_hot_q),
  .path_hot_q(path_hot_q),
  .wr_en(wr_en),
  .op_valid_q(op_valid_q),
  .decode_load(decode_load),
  .node_sum_q(node_sum_q),
  .part_hot_q(part_hot_q),
  .buf_fill_q(buf_fill_q),
  .buf_run_q(buf_run_q),
  .chan_row_wr(chan_row_wr),
  .forward_a_q(forward_a_q),
  .forward_b_q(forward_b_q),
  .chan_a(chan_a),
  .chan_b(chan_b),
  .copy_wr(copy_wr),
  .path_select(path_select),
  .path_hot_load(path_hot_load),
  .part_wr(part_wr)
);
