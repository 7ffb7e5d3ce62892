// Frozen-set engine against its mutated copy

module tk_fset_walk_miter
  import tk_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush,
    input logic                         start,
    input logic                         stop,
    input tk_set_key_t                  key,
    input logic        [SET_ADDR_W-1:0] word_index
);

  logic gold_header_valid, mutant_header_valid;
  logic [3:0] gold_code_log, mutant_code_log;
  tk_rm_e gold_rm, mutant_rm;
  logic [LIST_LOGS-1:0][COST_W-1:0] gold_cycles, mutant_cycles;
  logic gold_image_valid, mutant_image_valid;
  logic [63:0] gold_word, mutant_word;

  tk_fset_walk u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .stop(stop),
      .key(key),
      .header_valid(gold_header_valid),
      .header_code_log(gold_code_log),
      .header_rm(gold_rm),
      .header_cycles(gold_cycles),
      .image_valid(gold_image_valid),
      .word_index(word_index),
      .word(gold_word)
  );

  tk_fset_walk_mutant u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .stop(stop),
      .key(key),
      .header_valid(mutant_header_valid),
      .header_code_log(mutant_code_log),
      .header_rm(mutant_rm),
      .header_cycles(mutant_cycles),
      .image_valid(mutant_image_valid),
      .word_index(word_index),
      .word(mutant_word)
  );

`ifdef FORMAL

  // Start from reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Registers of one copy, less the two that the faults change. A register left out of these
  // lists can only make the induction fail, never pass.
  `define TK_WALK_STATE(u) {u.state_q, u.setup_step_q, u.key_q, u.e_log_q, u.k_log_q, \
      u.rate_low_q, u.code_log_q, u.block_shift_q, u.code_size_q, u.rm_q, u.low_cut_q, \
      u.high_cut_q, u.prefreeze_q, u.issue_q, u.row_q, u.remaining_q, \
      u.valid_w1, u.valid_w2, u.valid_w3, u.valid_w4, u.valid_w5, u.pos_w1, u.in_code_w2, \
      u.prefrozen_w2, u.block_w2, u.low_w2, u.pos_w2, u.usable_w3, u.pos_w3, u.usable_w4, \
      u.prefix_w4, u.count_w4, u.pos_w4, u.take_w5, u.pos_w5, u.frozen_q, u.word, u.nodes_start_q, \
      u.marks_start_q}
  `define TK_MARKS_STATE(u) {u.u_marks.running_q, u.u_marks.issue_q, u.u_marks.row_q, \
      u.u_marks.bcast_q, u.u_marks.k_q, u.u_marks.offset_q, u.u_marks.crc_first_q, \
      u.u_marks.in_table_q, u.u_marks.pattern_q, u.u_marks.valid_m1, \
      u.u_marks.valid_m2, u.u_marks.keep_m1, u.u_marks.value_m1, u.u_marks.count_m2, \
      u.u_marks.packed_m2, u.u_marks.staging_q, u.u_marks.fill_q, u.u_marks.word_q, \
      u.u_marks.marks, u.u_marks.crc_m1, u.u_marks.crc_packed_m2, u.u_marks.crc_order_q}
  `define TK_NODES_STATE(u) {u.u_nodes.issue_q, u.u_nodes.slice_q, u.u_nodes.last_slice_q, \
      u.u_nodes.code_log_q, u.u_nodes.valid_b, u.u_nodes.valid_c, u.u_nodes.valid_d, \
      u.u_nodes.valid_e, u.u_nodes.valid_f, u.u_nodes.slice_b, u.u_nodes.info_b, \
      u.u_nodes.slice_c, u.u_nodes.info_c, u.u_nodes.prefix_c, u.u_nodes.count_c, \
      u.u_nodes.crc_shift_q, u.u_nodes.slice_d, u.u_nodes.info_d, u.u_nodes.crc_d, \
      u.u_nodes.slice_e, u.u_nodes.info_e, u.u_nodes.kind_e, u.u_nodes.slice_f, \
      u.u_nodes.root_rate0_f, u.u_nodes.cost_f, u.u_nodes.high_split_f, u.u_nodes.high_cost_f, \
      u.u_nodes.write_c, u.u_nodes.write_d, u.u_nodes.clear_q, u.u_nodes.upper_q, \
      u.u_nodes.level_q, \
      u.u_nodes.total_q, u.u_nodes.done_q, u.u_nodes.slice_frozen_q, u.u_nodes.slice_cost_q, \
      u.u_nodes.crc_map, u.u_nodes.rate0_map, u.u_nodes.class_map, u.u_nodes.cycles}

  // Strengthen the induction with the state of both copies. The rate mode and the marks-done
  // flag can differ only while the engine is idle or in its first setup step, before either
  // is read.
  localparam logic [2:0] WALK_IDLE = 3'd0;
  localparam logic [2:0] WALK_SETUP = 3'd1;

  logic unread;

  assign unread = u_gold.state_q == WALK_IDLE
                  || (u_gold.state_q == WALK_SETUP && u_gold.setup_step_q == 2'd0);

  always_comb begin
    assert (`TK_WALK_STATE(u_gold) == `TK_WALK_STATE(u_mutant));
    assert (`TK_MARKS_STATE(u_gold) == `TK_MARKS_STATE(u_mutant));
    assert (`TK_NODES_STATE(u_gold) == `TK_NODES_STATE(u_mutant));
    assert (unread || u_gold.rate_puncture_q == u_mutant.rate_puncture_q);
    assert (unread || u_gold.u_marks.done_q == u_mutant.u_marks.done_q);
  end

  // Compare every output
  always_comb begin
    assert (gold_header_valid == mutant_header_valid);
    assert (gold_code_log == mutant_code_log);
    assert (gold_rm == mutant_rm);
    assert (gold_cycles == mutant_cycles);
    assert (gold_image_valid == mutant_image_valid);
    assert (gold_word == mutant_word);
  end

`endif

endmodule : tk_fset_walk_miter
