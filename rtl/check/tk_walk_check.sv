// Tree walk checker

module tk_walk_check
  import tk_pkg::*;
#(
    localparam int SLOTS = 2,
    localparam int WORD_BITS = 64,
    localparam int STORED_WORDS = 3 * ((CODE_MAX + WORD_BITS - 1) / WORD_BITS) +
        (2 * CODE_MAX + WORD_BITS - 1) / WORD_BITS,
    localparam int IMAGE_BITS = 5 * CODE_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic core_gate_en,
    input logic core_walk_start,
    input logic fset_core_wr_valid,
    input logic [SET_ADDR_W-1:0] fset_core_wr_addr,
    input logic [RECORD_W-1:0] fset_core_wr_data,
    input logic fill_sel,
    input logic walk_en,
    input logic column_en,
    input logic taken_d,
    input logic node_info_en,
    input tk_op_t walk_core_op_s0,
    input tk_op_t walk_core_step_op_s0,
    input tk_op_t walk_core_start_op_s0,
    input logic [CODE_LOG_MAX:0] walk_core_step_hot_s0,
    input logic [SLOTS-1:0][STORED_WORDS-1:0] set_word_wr,
    input logic [IMAGE_BITS-1:0] slot_image[SLOTS]
);

  logic walk_group_en;
  logic in_reset;

  // Map the stored words to their image addresses: the frozen, CRC and Rate-0
  // maps, then the classes at two bits a node
  function automatic int section_bits(input int section);
    return (section == 3) ? 2 * CODE_MAX : CODE_MAX;
  endfunction

  function automatic int section_words(input int section);
    return (section_bits(section) + WORD_BITS - 1) / WORD_BITS;
  endfunction

  function automatic int stored_section(input int index);
    int first;
    first = 0;
    for (int section = 0; section < 4; section++) begin
      if ((index >= first) && (index < first + section_words(section))) return section;
      first += section_words(section);
    end
    return 3;
  endfunction

  function automatic int stored_word(input int index);
    int first;
    first = 0;
    for (int section = 0; section < stored_section(index); section++) begin
      first += section_words(section);
    end
    return index - first;
  endfunction

  function automatic int stored_addr(input int index);
    case (stored_section(
        index
    ))
      0: return SET_WORD_FROZEN + stored_word(index);
      1: return SET_WORD_CRC + stored_word(index);
      2: return SET_WORD_RATE0 + stored_word(index);
      default: return SET_WORD_CLASS + stored_word(index);
    endcase
  endfunction

  function automatic int stored_bits(input int index);
    int left;
    left = section_bits(stored_section(index)) - stored_word(index) * WORD_BITS;
    return (left < WORD_BITS) ? left : WORD_BITS;
  endfunction

  function automatic int stored_low(input int index);
    return stored_section(index) * CODE_MAX + stored_word(index) * WORD_BITS;
  endfunction

  // Skip the first clock edge of a run
  // A run from a random state whose reset input is already low gives no
  // falling edge, and the walk's flip-flops take their reset values only at
  // that edge.
  bit clock_seen = 1'b0;

  always_ff @(posedge clk) begin
    clock_seen <= 1'b1;
  end

  assign in_reset = !rst_n || !clock_seen;

  // Walk state and job registers run on the core clock
  assign walk_group_en = flush || core_walk_start || walk_en || column_en || taken_d ||
      node_info_en;

  a_walk_enable_in_gate :
  assert property (@(posedge clk) disable iff (in_reset) walk_group_en |-> core_gate_en);

  // Check that a start issues the start operation
  a_op_is_start :
  assert property (@(posedge clk) disable iff (in_reset)
    core_walk_start |-> (walk_core_op_s0 == walk_core_start_op_s0));

  // Check that other cycles issue the stepped operation
  a_op_is_step :
  assert property (@(posedge clk) disable iff (in_reset)
    !core_walk_start |-> (walk_core_op_s0 == walk_core_step_op_s0));

  // Check that the start operation is valid
  a_start_op_valid :
  assert property (@(posedge clk) disable iff (in_reset) walk_core_start_op_s0.valid);

  // Check that an invalid step has stage 0
  // tk_llrpe decodes its channel part selects from the stage of the stepped
  // operation whether or not it is valid, and stage 0 matches no part.
  a_step_invalid_stage_0 :
  assert property (@(posedge clk) disable iff (in_reset)
    !walk_core_step_op_s0.valid |-> (walk_core_step_op_s0.stage == '0));

  // Check that an invalid step has the one-hot stage of stage 0
  // The forwarding flags of tk_llrpe are formed from it and must then stay clear.
  a_step_invalid_hot :
  assert property (@(posedge clk) disable iff (in_reset)
    !walk_core_step_op_s0.valid |-> (walk_core_step_hot_s0 == (CODE_LOG_MAX + 1)'(1)));

  // Every set-image word opens its gate exactly when the subsystem writes it into the fill slot
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    for (genvar index = 0; index < STORED_WORDS; index++) begin : g_word
      localparam int ADDR = stored_addr(index);
      localparam int LOW = stored_low(index);
      localparam int BITS = stored_bits(index);

      logic word_write;
      logic [BITS-1:0] word_now;
      logic loaded_q;
      logic held_q;
      logic [BITS-1:0] word_last_q;
      logic [BITS-1:0] data_last_q;

      assign word_write = fset_core_wr_valid && (fill_sel == 1'(slot)) &&
          (fset_core_wr_addr == SET_ADDR_W'(ADDR));
      assign word_now = slot_image[slot][LOW+:BITS];

      always_ff @(posedge clk) begin
        loaded_q <= word_write && !in_reset;
        held_q <= !word_write && !in_reset;
        word_last_q <= word_now;
        data_last_q <= fset_core_wr_data[BITS-1:0];
      end

      a_set_gate_on_write :
      assert property (@(posedge clk) disable iff (in_reset) word_write |-> set_word_wr[slot][index]);

      a_set_gate_only_on_write :
      assert property (@(posedge clk) disable iff (in_reset) set_word_wr[slot][index] |-> word_write);

      // Check that the gated word loads on its write and holds otherwise
      a_set_word_loads :
      assert property (@(posedge clk) disable iff (in_reset) loaded_q |-> (word_now == data_last_q));

      a_set_word_holds :
      assert property (@(posedge clk) disable iff (in_reset) held_q |-> (word_now == word_last_q));
    end
  end

endmodule : tk_walk_check

bind tk_walk tk_walk_check u_walk_check (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .core_gate_en(core_gate_en),
    .core_walk_start(core_walk_start),
    .fset_core_wr_valid(fset_core_wr_valid),
    .fset_core_wr_addr(fset_core_wr_addr),
    .fset_core_wr_data(fset_core_wr_data),
    .fill_sel(fill_sel_q),
    .walk_en(walk_en),
    .column_en(column_en),
    .taken_d(taken_d),
    .node_info_en(node_info_en),
    .walk_core_op_s0(walk_core_op_s0),
    .walk_core_step_op_s0(walk_core_step_op_s0),
    .walk_core_start_op_s0(walk_core_start_op_s0),
    .walk_core_step_hot_s0(walk_core_step_hot_s0),
    .set_word_wr(set_word_wr),
    .slot_image(slot_image)
);
