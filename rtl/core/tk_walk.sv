// Decoder tree walk

module tk_walk
  import tk_pkg::*;
(
    input  logic                    clk,
    input  logic                    clk_core,
    input  logic                    rst_n,
    input  logic                    flush,
    input  logic                    core_gate_en,
    input  logic                    core_gate_test,
    input  logic                    core_walk_start,
    input  logic   [           1:0] core_walk_list_log,
    input  logic                    fset_core_wr_valid,
    input  logic   [SET_ADDR_W-1:0] fset_core_wr_addr,
    input  logic   [  RECORD_W-1:0] fset_core_wr_data,
    output tk_op_t                  walk_core_op_s0,
    output tk_op_t                  walk_core_step_op_s0,
    output tk_op_t                  walk_core_start_op_s0,
    output logic   [CODE_LOG_MAX:0] walk_core_step_hot_s0,
    output tk_op_t                  walk_core_op_s1,
    output logic   [           3:0] walk_core_code_log,
    output logic                    walk_core_end,
    output logic                    walk_core_busy
);

  localparam int SLOTS = 2;
  localparam int MAP_WORD_BITS = 64;
  localparam int LEAF_W = CODE_LOG_MAX;
  localparam int STAGES = CODE_LOG_MAX;
  localparam int FG_SHORT_MAX = 6;
  localparam int STEP_COUNT_W = STEP_W + 1;

  // Stored sections of the set image: frozen, CRC and Rate-0 maps, then the classes
  localparam int SECTIONS = 4;
  localparam int SECTION_CLASS = 3;
  localparam int IMAGE_BITS = 5 * CODE_MAX;

  function automatic int section_addr(input int section);
    case (section)
      0: return SET_WORD_FROZEN;
      1: return SET_WORD_CRC;
      2: return SET_WORD_RATE0;
      default: return SET_WORD_CLASS;
    endcase
  endfunction

  function automatic int section_bits(input int section);
    return (section == SECTION_CLASS) ? 2 * CODE_MAX : CODE_MAX;
  endfunction

  function automatic int section_words(input int section);
    return (section_bits(section) + MAP_WORD_BITS - 1) / MAP_WORD_BITS;
  endfunction

  function automatic int section_first(input int section);
    int first;
    first = 0;
    for (int earlier = 0; earlier < section; earlier++) first += section_words(earlier);
    return first;
  endfunction

  localparam int STORED_WORDS = section_first(SECTIONS);

  // Width of one stored word, short only when a map is below 64 bits
  function automatic int word_bits(input int section, input int word);
    int left;
    left = section_bits(section) - word * MAP_WORD_BITS;
    return (left < MAP_WORD_BITS) ? left : MAP_WORD_BITS;
  endfunction

  // Set slots
  logic                                    fill_sel_q;
  logic                                    run_sel_q;
  logic [           3:0]                   slot_code_log_q[SLOTS];
  logic [IMAGE_BITS-1:0]                   slot_image     [SLOTS];
  logic [IMAGE_BITS-1:0]                   fill_image;
  logic [IMAGE_BITS-1:0]                   run_image;
  logic [     SLOTS-1:0][STORED_WORDS-1:0] set_word_wr;

  // Nodes whose first leaf is the next one, one entry per stage
  typedef struct packed {
    logic [STAGES-1:0]   whole;
    tk_op_e [STAGES-1:0] kind;
    logic [STAGES-1:0]   crc;
  } column_t;

  column_t                                    column_running;
  column_t                                    column_first;
  column_t                                    column_d;
  logic           [      STAGES-1:0]          column_whole_q;
  tk_op_e         [      STAGES-1:0]          column_kind_q;
  logic           [      STAGES-1:0]          column_crc_q;
  logic                                       column_en;

  // Walk state
  tk_op_t                                     op_q;
  tk_op_t                                     op_d;
  tk_op_t                                     op_step;
  tk_op_t                                     op_start;
  logic                                       step_done;
  logic           [             3:0]          code_log_q;
  logic           [             1:0]          list_log_q;
  logic           [      STEP_W-1:0]          step_last_q;
  logic                                       step_none_q;
  logic           [STEP_COUNT_W-1:0]          steps_d;
  logic           [      LEAF_W-1:0]          leaf_q;
  logic           [      LEAF_W-1:0]          leaf_next_q;
  logic           [         K_W-1:0]          info_q;
  logic           [        STAGES:0][K_W-1:0] node_info_q;
  logic                                       end_q;
  logic                                       walk_done;
  logic                                       taken_d;
  logic           [             3:0]          taken_stage;
  tk_op_e                                     taken_kind;
  logic                                       taken_crc;
  logic                                       walk_en;
  logic                                       node_info_en;
  logic                                       unused_gate_en;
  logic           [             3:0]          start_code_log;
  logic           [        STAGES:0]          stage_hot_q;
  logic           [        STAGES:0]          top_mask_q;
  logic           [        STAGES:0]          step_hot;
  logic           [        STAGES:0]          start_hot;
  logic           [        STAGES:0]          start_top_mask;
  logic                                       right_node;
  tk_set_header_t                             header;
  logic                                       unused_header;

  // Offset of stage s in the Rate-0 map and the class fields
  function automatic int node_offset(input int stage);
    return CODE_MAX - ((2 * CODE_MAX) >> stage);
  endfunction

  // Bit of a leaf index at a stage, 0 above the index width
  function automatic logic stage_bit(input logic [LEAF_W-1:0] index, input logic [3:0] stage);
    logic result;
    result = 1'b0;
    for (int s = 0; s < LEAF_W; s++) begin
      if (stage == 4'(s)) result = index[s];
    end
    return result;
  endfunction

  // First leaf of the node at a stage that holds a leaf
  function automatic logic [LEAF_W-1:0] node_leaf(input logic [LEAF_W-1:0] index,
                                                  input logic [3:0] stage);
    logic [LEAF_W-1:0] result;
    result = index;
    for (int s = 0; s < LEAF_W; s++) begin
      if (stage > 4'(s)) result[s] = 1'b0;
    end
    return result;
  endfunction

  // Last chunk index of an F or G operation
  function automatic logic [CHUNK_W-1:0] fg_last_chunk(input logic [3:0] stage);
    logic [CHUNK_W-1:0] result;
    result = '0;
    for (int s = FG_SHORT_MAX + 1; s <= CODE_LOG_MAX; s++) begin
      if (stage == 4'(s)) result = CHUNK_W'((1 << (s - FG_SHORT_MAX)) - 1);
    end
    return result;
  endfunction

  // Last read chunk of a Rate-0 node
  function automatic logic [CHUNK_W-1:0] rate0_last_read(input logic [3:0] stage);
    logic [CHUNK_W-1:0] result;
    result = '0;
    for (int s = FAST_STAGE_MAX + 1; s <= CODE_LOG_MAX; s++) begin
      if (stage == 4'(s)) result = CHUNK_W'((1 << (s - FAST_STAGE_MAX)) - 1);
    end
    return result;
  endfunction

  // Step count of a Rate-1 or SPC node
  function automatic logic [STEP_COUNT_W-1:0] node_steps(
      input tk_op_e kind, input logic [3:0] stage, input logic crc, input logic [1:0] list_log);
    logic [STEP_COUNT_W-1:0] steps;
    logic [STEP_COUNT_W-1:0] list_size;
    logic [STEP_COUNT_W-1:0] size;
    list_size = STEP_COUNT_W'(1) << list_log;
    size = (stage > 4'(STEP_W)) ? STEP_COUNT_W'(LIST_MAX) : STEP_COUNT_W'(1) << stage;
    steps = '0;
    if (kind == OP_RATE1 && !crc) begin
      steps = (list_size - STEP_COUNT_W'(1) < size) ? list_size - STEP_COUNT_W'(1) : size;
    end
    if (kind == OP_SPC) steps = (list_size < size) ? list_size : size;
    return steps;
  endfunction

  // Information bits of a node taken whole
  function automatic logic [K_W-1:0] node_info_bits(input tk_op_e kind, input logic [3:0] stage);
    logic [K_W-1:0] size;
    size = K_W'(1) << stage;
    case (kind)
      OP_LEAF_INFO, OP_REP: return K_W'(1);
      OP_RATE1: return size;
      OP_SPC: return size - K_W'(1);
      default: return '0;
    endcase
  endfunction

  // First chunk of a new operation
  function automatic tk_op_t new_op(input tk_op_e kind, input logic [3:0] stage, input logic right,
                                    input logic crc, input logic [LEAF_W-1:0] leaf,
                                    input logic [K_W-1:0] info);
    tk_op_t op;
    op = '0;
    op.valid = 1'b1;
    op.op = kind;
    op.stage = stage;
    op.first = 1'b1;
    op.right = right;
    op.crc = crc;
    op.leaf = leaf;
    op.info = info;
    case (kind)
      OP_F, OP_G: begin
        op.phase = PH_PLAIN;
        op.last  = (fg_last_chunk(stage) == '0);
      end
      OP_COMBINE, OP_LEAF_FROZEN: begin
        op.phase = PH_PLAIN;
        op.last  = 1'b1;
      end
      OP_LEAF_INFO: op.phase = PH_CAND;
      default: op.phase = PH_READ;
    endcase
    return op;
  endfunction

  // Class, operation and CRC flag of every node that starts at a leaf
  function automatic column_t node_column(
      input logic [CODE_MAX-1:0] frozen, input logic [CODE_MAX-1:0] crc,
      input logic [CODE_MAX-1:0] rate0_map, input logic [CODE_MAX-1:0][1:0] class_map,
      input logic [LEAF_W-1:0] leaf);
    column_t               column;
    logic     [LEAF_W-1:0] last_leaf;
    logic                  rate0;
    tk_fast_e              kind;
    int                    field;

    column.whole = '0;
    column.crc   = '0;
    for (int s = 0; s < STAGES; s++) begin
      column.kind[s] = OP_LEAF_FROZEN;
    end

    column.whole[0] = 1'b1;
    column.kind[0]  = frozen[leaf] ? OP_LEAF_FROZEN : OP_LEAF_INFO;
    column.crc[0]   = crc[leaf];

    for (int s = 1; s < STAGES; s++) begin
      last_leaf = leaf | LEAF_W'((1 << s) - 1);
      field = node_offset(s) + (int'(leaf) >> s);
      rate0 = rate0_map[field];
      kind = FAST_NONE;
      if (s <= FAST_STAGE_MAX) begin
        kind = tk_fast_e'(class_map[field]);
      end
      column.whole[s] = rate0 || (kind != FAST_NONE);
      case (kind)
        FAST_REP: column.kind[s] = OP_REP;
        FAST_RATE1: column.kind[s] = OP_RATE1;
        FAST_SPC: column.kind[s] = OP_SPC;
        default: column.kind[s] = OP_RATE0;
      endcase
      if (rate0) column.kind[s] = OP_RATE0;
      column.crc[s] = !rate0 && (kind inside {FAST_REP, FAST_RATE1}) && crc[last_leaf];
    end
    return column;
  endfunction

  // Take the code length from the header word
  assign header = tk_set_header_t'(fset_core_wr_data);
  assign unused_header = ^{header.reserved, header.predicted, header.bcast, header.rm_mode,
                           header.k, header.a_prime, header.e};

  assign unused_gate_en = core_gate_en;

  // Clamp the stored code length to the built range
  always_comb begin
    start_code_log = slot_code_log_q[fill_sel_q];
    if (start_code_log > 4'(CODE_LOG_MAX)) start_code_log = 4'(CODE_LOG_MAX);
    if (start_code_log < 4'(CODE_LOG_MIN)) start_code_log = 4'(CODE_LOG_MIN);
  end

  // Select slots
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      fill_sel_q <= 1'b0;
      run_sel_q  <= 1'b0;
    end else if (flush) begin
      fill_sel_q <= 1'b0;
      run_sel_q  <= 1'b0;
    end else if (core_walk_start) begin
      fill_sel_q <= ~fill_sel_q;
      run_sel_q  <= fill_sel_q;
    end
  end

  // Store the header and the four maps of the set image
  // Each word of a slot is a write group on the free-running clock, because the
  // subsystem loads the fill slot while the core clock may be stopped. The write
  // is taken straight from the ports, so it lands in the slot selected in its
  // own cycle also when a start toggles the select.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic slot_wr;
    logic header_wr;

    assign slot_wr   = fset_core_wr_valid && (fill_sel_q == 1'(slot));
    assign header_wr = slot_wr && (fset_core_wr_addr == SET_ADDR_W'(SET_WORD_HEADER));

    // Keep the code length on the free-running clock, too few flops to gate
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_code_log_q[slot] <= 4'(CODE_LOG_MIN);
      end else if (header_wr) begin
        slot_code_log_q[slot] <= header.code_log;
      end
    end

    for (genvar section = 0; section < SECTIONS; section++) begin : g_section
      localparam int LOW = section * CODE_MAX;

      for (genvar word = 0; word < section_words(section); word++) begin : g_word
        localparam int BITS = word_bits(section, word);
        localparam int ADDR = section_addr(section) + word;

        logic            word_wr;
        logic            clk_word;
        logic [BITS-1:0] word_q;

        assign word_wr = slot_wr && (fset_core_wr_addr == SET_ADDR_W'(ADDR));
        assign set_word_wr[slot][section_first(section)+word] = word_wr;

        tk_clock_gate u_gate_set_word (
            .clk        (clk),
            .enable     (set_word_wr[slot][section_first(section)+word]),
            .test_enable(core_gate_test),
            .clk_gated  (clk_word)
        );

        // Reset to an all-frozen set with no CRC bits, Rate-0 nodes or classes
        always_ff @(posedge clk_word or negedge rst_n) begin
          if (!rst_n) begin
            word_q <= (section == 0) ? '1 : '0;
          end else if (word_wr) begin
            word_q <= fset_core_wr_data[BITS-1:0];
          end
        end

        assign slot_image[slot][LOW+word*MAP_WORD_BITS+:BITS] = word_q;
      end
    end
  end

  // Forward a word written in the start cycle into the first column
  // The set generator may write the last word in the cycle of the start, and at
  // N = 64 and below the first node is classified in that cycle.
  for (genvar section = 0; section < SECTIONS; section++) begin : g_forward
    localparam int LOW = section * CODE_MAX;

    for (genvar word = 0; word < section_words(section); word++) begin : g_word
      localparam int BITS = word_bits(section, word);
      localparam int ADDR = section_addr(section) + word;
      localparam int FIRST = LOW + word * MAP_WORD_BITS;

      logic word_hit;

      assign word_hit = fset_core_wr_valid && (fset_core_wr_addr == SET_ADDR_W'(ADDR));
      assign fill_image[FIRST+:BITS] = word_hit ? fset_core_wr_data[BITS-1:0] :
          slot_image[fill_sel_q][FIRST+:BITS];
    end
  end

  assign run_image = slot_image[run_sel_q];

  // Classify every node whose first leaf is the next one
  // The first column of a walk is looked up at leaf 0 of the slot being
  // started, because a one-chunk F at the root enters its left child in the
  // next cycle. The start only picks between the two lookups, so that it stays
  // off the lookup path.
  assign column_running = node_column(
      run_image[0+:CODE_MAX],
      run_image[CODE_MAX+:CODE_MAX],
      run_image[2*CODE_MAX+:CODE_MAX],
      run_image[3*CODE_MAX+:2*CODE_MAX],
      leaf_next_q
  );
  assign column_first = node_column(
      fill_image[0+:CODE_MAX],
      fill_image[CODE_MAX+:CODE_MAX],
      fill_image[2*CODE_MAX+:CODE_MAX],
      fill_image[3*CODE_MAX+:2*CODE_MAX],
      '0
  );
  assign column_d = core_walk_start ? column_first : column_running;

  // Register the column one cycle ahead of its use
  // A node taken whole lasts at least one cycle before the G that enters the
  // next column, so the column registered from leaf_next_q is always current.
  // An idle walk reads no column, so the column loads only while a walk runs.
  assign column_en = core_walk_start || op_q.valid;

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      column_whole_q <= '0;
      column_crc_q   <= '0;
      for (int s = 0; s < STAGES; s++) begin
        column_kind_q[s] <= OP_LEAF_FROZEN;
      end
    end else if (column_en) begin
      column_whole_q <= column_d.whole;
      column_kind_q  <= column_d.kind;
      column_crc_q   <= column_d.crc;
    end
  end

  // Choose the next operation of a running walk
  always_comb begin
    logic [3:0] child;
    logic [3:0] parent;
    logic       ascend;

    op_step = op_q;
    step_done = 1'b0;
    child = op_q.stage - 4'd1;
    parent = op_q.stage + 4'd1;
    ascend = 1'b0;

    if (op_q.valid && !op_q.last) begin
      op_step.chunk = op_q.chunk + CHUNK_W'(1);
      op_step.first = 1'b0;
      case (op_q.op)
        OP_F, OP_G: op_step.last = (op_step.chunk == fg_last_chunk(op_q.stage));
        OP_RATE0: begin
          if (op_q.chunk == rate0_last_read(op_q.stage)) begin
            op_step.phase = PH_COMMIT;
            op_step.last  = 1'b1;
          end
        end
        OP_LEAF_INFO, OP_REP: begin
          case (op_q.phase)
            PH_READ: op_step.phase = PH_CAND;
            PH_CAND: op_step.phase = PH_CMP;
            PH_CMP:  op_step.phase = PH_RANK;
            default: begin
              op_step.phase = PH_SEL;
              op_step.last  = 1'b1;
            end
          endcase
        end
        default: begin
          case (op_q.phase)
            PH_READ: op_step.phase = PH_WAIT;
            PH_CAND: op_step.phase = PH_CMP;
            PH_CMP:  op_step.phase = PH_RANK;
            PH_RANK: op_step.phase = PH_SEL;
            default: begin
              if ((op_q.phase == PH_WAIT) ? step_none_q : (op_q.step == step_last_q)) begin
                op_step.phase = PH_COMMIT;
                op_step.step  = '0;
                op_step.last  = 1'b1;
              end else begin
                op_step.phase = PH_CAND;
                op_step.step  = (op_q.phase == PH_WAIT) ? '0 : op_q.step + STEP_W'(1);
              end
            end
          endcase
        end
      endcase
    end else if (op_q.valid) begin
      case (op_q.op)
        OP_F, OP_G: begin
          if (column_whole_q[child]) begin
            op_step = new_op(
              column_kind_q[child],
              child,
              stage_bit(
                leaf_next_q, child
              ),
              column_crc_q[child],
              leaf_next_q,
              info_q
            );
          end else begin
            op_step = new_op(OP_F, child, stage_bit(leaf_next_q, child), 1'b0, leaf_next_q, info_q);
          end
        end
        default: ascend = 1'b1;
      endcase
    end

    // Leave a node taken whole or combined
    if (ascend) begin
      if (!stage_bit(leaf_q, op_q.stage)) begin
        op_step = new_op(
          OP_G,
          parent,
          stage_bit(
            leaf_q, parent
          ),
          1'b0,
          node_leaf(
            leaf_q, parent
          ),
          node_info_q[parent]
        );
      end else if (parent < code_log_q) begin
        op_step = new_op(
          OP_COMBINE,
          parent,
          stage_bit(
            leaf_q, parent
          ),
          1'b0,
          node_leaf(
            leaf_q, parent
          ),
          node_info_q[parent]
        );
      end else begin
        op_step   = '0;
        step_done = 1'b1;
      end
    end
  end

  // Start a walk
  assign op_start = new_op(OP_F, start_code_log, 1'b0, 1'b0, '0, '0);
  assign op_d = core_walk_start ? op_start : op_step;
  assign walk_done = step_done && !core_walk_start;

  // Take a node whole as the F or G above it ends
  // Only that step enters a node that is not an F, G or combine. The node counts
  // are therefore decoded from the registered operation and column, off the
  // multiplexers of the stepped operation. A start issues an F and counts no node.
  assign taken_stage = op_q.stage - 4'd1;
  assign taken_kind = column_kind_q[taken_stage];
  assign taken_crc = column_crc_q[taken_stage];
  assign taken_d = !core_walk_start && op_q.valid && op_q.last && (op_q.op inside {OP_F, OP_G})
                   && column_whole_q[taken_stage];

  // Decode the stage of the stepped operation from the registered stage alone. It stays, moves
  // to the child after an F or G, to the parent on the way up, or to 0 at the end of the walk.
  // The partial-sum and LLR copy selects wait for this decode, so it must not go through the
  // column lookup.
  assign right_node = |(stage_hot_q[LEAF_W-1:0] & leaf_q);

  always_comb begin
    if (!op_q.valid) begin
      step_hot = (STAGES + 1)'(1);
    end else if (!op_q.last) begin
      step_hot = stage_hot_q;
    end else if (op_q.op inside {OP_F, OP_G}) begin
      step_hot = stage_hot_q >> 1;
    end else if (!right_node || !(|(stage_hot_q & top_mask_q))) begin
      step_hot = stage_hot_q << 1;
    end else begin
      step_hot = (STAGES + 1)'(1);
    end
  end

  // Mark the first stage whose parent is the root
  always_comb begin
    start_hot = (STAGES + 1)'(1) << start_code_log;
    for (int t = 0; t <= STAGES; t++) start_top_mask[t] = (4'(t + 1) >= start_code_log);
  end

  // Step the walk while it runs and in the cycle after its end
  // An idle walk holds the operation at zero and the stage at 0, which is what
  // it would load.
  assign walk_en = flush || core_walk_start || op_q.valid || end_q;

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      stage_hot_q <= (STAGES + 1)'(1);
      top_mask_q  <= '1;
    end else if (flush) begin
      stage_hot_q <= (STAGES + 1)'(1);
      top_mask_q  <= '1;
    end else if (core_walk_start) begin
      stage_hot_q <= start_hot;
      top_mask_q  <= start_top_mask;
    end else if (walk_en) begin
      stage_hot_q <= step_hot;
    end
  end

  // Register the operation
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      op_q  <= '0;
      end_q <= 1'b0;
    end else if (flush) begin
      op_q  <= '0;
      end_q <= 1'b0;
    end else if (walk_en) begin
      op_q  <= op_d;
      end_q <= walk_done;
    end
  end

  // Keep the job's code length and list size
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      code_log_q <= 4'(CODE_LOG_MIN);
      list_log_q <= '0;
    end else if (flush) begin
      code_log_q <= 4'(CODE_LOG_MIN);
      list_log_q <= '0;
    end else if (core_walk_start) begin
      code_log_q <= start_code_log;
      list_log_q <= core_walk_list_log;
    end
  end

  // Count the steps of each node as it is issued
  assign steps_d = node_steps(taken_kind, taken_stage, taken_crc, list_log_q);

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      step_last_q <= '0;
      step_none_q <= 1'b1;
    end else if (flush) begin
      step_last_q <= '0;
      step_none_q <= 1'b1;
    end else if (taken_d) begin
      step_last_q <= STEP_W'(steps_d - STEP_COUNT_W'(1));
      step_none_q <= (steps_d == '0);
    end
  end

  // Track leaves and information bits
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      leaf_q <= '0;
      leaf_next_q <= '0;
      info_q <= '0;
    end else if (flush || core_walk_start) begin
      leaf_q <= '0;
      leaf_next_q <= '0;
      info_q <= '0;
    end else if (taken_d) begin
      leaf_q <= leaf_next_q;
      leaf_next_q <= leaf_next_q + (LEAF_W'(1) << taken_stage);
      info_q <= info_q + node_info_bits(taken_kind, taken_stage);
    end
  end

  // Note the first information bit of every split node
  assign node_info_en = flush || (op_d.valid && op_d.first && (op_d.op == OP_F));

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      node_info_q <= '0;
    end else if (flush) begin
      node_info_q <= '0;
    end else if (node_info_en) begin
      node_info_q[op_d.stage] <= op_d.info;
    end
  end

  assign walk_core_op_s0 = op_d;
  assign walk_core_step_op_s0 = op_step;
  assign walk_core_start_op_s0 = op_start;
  assign walk_core_step_hot_s0 = step_hot;
  assign walk_core_op_s1 = op_q;
  assign walk_core_code_log = code_log_q;
  assign walk_core_end = end_q;
  assign walk_core_busy = op_q.valid;

endmodule : tk_walk
