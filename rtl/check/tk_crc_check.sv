// CRC unit gating checks

module tk_crc_check
  import tk_pkg::*;
#(
    parameter int COLUMN_GROUPS = 1,
    parameter int SET_SLOTS = 2,
    localparam int MARKS_PER_WORD = 8,
    localparam int MARK_INDEX_W = $clog2(SET_WORD_CRC - SET_WORD_MARKS),
    localparam int COLUMN_ROWS = (K_MAX + FAST_SIZE_MAX - 1) / FAST_SIZE_MAX,
    localparam int COLUMN_DEPTH = SET_SLOTS * COLUMN_ROWS,
    localparam int COLUMN_ADDR_W = $clog2(COLUMN_DEPTH)
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    flush,
    input logic                                                    core_crc_start,
    input logic                                                    core_gate_en,
    input logic            [     LIST_MAX-1:0]                     core_path_gate_en,
    input logic            [     LIST_MAX-1:0]                     core_path_used,
    input logic                                                    core_gate_test,
    input logic                                                    crc_core_halt,
    input tk_core_result_t                                         crc_core_result,
    input logic                                                    init_q,
    input logic                                                    running_q,
    input logic                                                    done_q,
    input logic                                                    end_d1_q,
    input logic                                                    end_d2_q,
    input logic                                                    walk_crc_end,
    input logic                                                    op_first,
    input logic                                                    fold,
    input logic            [     LIST_MAX-1:0]                     fail_q,
    input logic            [     LIST_MAX-1:0]                     path_en,
    input logic                                                    node_read,
    input logic                                                    node_form,
    input logic                                                    set_flush,
    input logic                                                    fset_core_wr_valid,
    input logic            [   SET_ADDR_W-1:0]                     fset_core_wr_addr,
    input logic            [             63:0]                     fset_core_wr_data,
    input logic                                                    fill_select_q,
    input logic                                                    header_wr,
    input logic                                                    header_gate_en,
    input logic                                                    header_gate_test,
    input logic            [    SET_SLOTS-1:0][         K_W-1:0]   header_a_prime_q,
    input logic            [    SET_SLOTS-1:0][         K_W-1:0]   header_k_q,
    input logic            [    SET_SLOTS-1:0]                     header_bcast_q,
    input logic                                                    mark_gate_en,
    input logic                                                    mark_gate_test,
    input logic                                                    mark_valid_q,
    input logic                                                    mark_slot_q,
    input logic            [ MARK_INDEX_W-1:0]                     mark_index_q,
    input logic            [MARKS_PER_WORD-1:0][         K_W-1:0]  mark_q,
    input logic            [MARKS_PER_WORD-1:0][           K_W:0]  pow_index_q,
    input logic            [MARKS_PER_WORD-1:0]                    mark_used_q,
    input logic            [    SET_SLOTS-1:0]                     inverse_en,
    input logic            [    SET_SLOTS-1:0][K_MAX-1:0][K_W-1:0] inverse_q
);

  localparam int BANKS_PER_GROUP = FAST_SIZE_MAX / COLUMN_GROUPS;

  logic armed_q;
  logic core_en;
  logic core_open;
  tk_set_header_t wr_header;
  logic unused_header;
  logic header_load;
  logic header_open;
  logic header_written_q;
  logic header_slot_q;
  logic [2*K_W:0] header_data_q;
  logic [2*K_W:0] header_other_q;
  logic mark_open;
  logic [MARK_INDEX_W-1:0] wr_index;

  // Arm the checks after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed_q <= 1'b0;
    else armed_q <= 1'b1;
  end

  // Collect the enables on the core clock
  assign core_en = flush || core_crc_start || init_q || done_q || op_first || fold || (|fail_q)
                   || walk_crc_end || end_d1_q || end_d2_q || running_q || node_form;
  assign core_open = core_gate_en || core_gate_test;

  a_core_gate :
  assert property (@(posedge clk) disable iff (!armed_q) core_en |-> core_gate_en);

  // Check the result fields against their loads
  a_result_held :
  assert property (@(posedge clk) disable iff (!armed_q)
    !$past(core_open && (flush || end_d2_q))
    |-> ({crc_core_result.found, crc_core_result.rnti_index, crc_core_result.metric,
          crc_core_result.bits}
         === $past({crc_core_result.found, crc_core_result.rnti_index, crc_core_result.metric,
                    crc_core_result.bits})));

  a_result_job_held :
  assert property (@(posedge clk) disable iff (!armed_q)
    !$past(core_open && (flush || core_crc_start))
    |-> ({crc_core_result.carrier, crc_core_result.attempt}
         === $past({crc_core_result.carrier, crc_core_result.attempt})));

  a_result_count_held :
  assert property (@(posedge clk) disable iff (!armed_q)
    !$past(core_open && (flush || core_crc_start || running_q))
    |-> (crc_core_result.measured === $past(crc_core_result.measured)));

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_slot
    // Check the path clock of every slot
    a_path_gate :
    assert property (@(posedge clk) disable iff (!armed_q)
      path_en[l] |-> core_path_gate_en[l]);

    // Check that a slot outside the job is never written, nor any slot of a halted core
    a_unused_quiet :
    assert property (@(posedge clk) disable iff (!armed_q)
      !core_path_used[l] |-> !path_en[l]);

    a_halt_quiet :
    assert property (@(posedge clk) disable iff (!armed_q)
      crc_core_halt |-> !path_en[l]);

  end

  // Check the header group
  assign wr_header = tk_set_header_t'(fset_core_wr_data);
  assign unused_header = ^{wr_header.reserved, wr_header.predicted, wr_header.rm_mode,
                           wr_header.code_log, wr_header.e};
  assign header_load = set_flush || header_wr;
  assign header_open = header_gate_en || header_gate_test;

  a_set_header :
  assert property (@(posedge clk) disable iff (!armed_q) header_load |-> header_gate_en);

  always_ff @(posedge clk) begin
    header_written_q <= header_wr && !set_flush;
    header_slot_q <= fill_select_q;
    header_data_q <= {wr_header.a_prime, wr_header.k, wr_header.bcast};
    header_other_q <= {header_a_prime_q[~fill_select_q], header_k_q[~fill_select_q],
                       header_bcast_q[~fill_select_q]};
  end

  a_set_header_loads :
  assert property (@(posedge clk) disable iff (!armed_q)
    header_written_q
    |-> (({header_a_prime_q[header_slot_q], header_k_q[header_slot_q],
           header_bcast_q[header_slot_q]} == header_data_q)
         && ({header_a_prime_q[~header_slot_q], header_k_q[~header_slot_q],
              header_bcast_q[~header_slot_q]} === header_other_q)));

  a_set_header_cleared :
  assert property (@(posedge clk) disable iff (!armed_q)
    $past(set_flush) |-> ({header_a_prime_q, header_k_q, header_bcast_q} == '0));

  a_set_header_holds :
  assert property (@(posedge clk) disable iff (!armed_q)
    !$past(header_open && header_load)
    |-> ({header_a_prime_q, header_k_q, header_bcast_q}
         === $past({header_a_prime_q, header_k_q, header_bcast_q})));

  // Check the mark register
  assign mark_open = mark_gate_en || mark_gate_test;
  assign wr_index = MARK_INDEX_W'(fset_core_wr_addr - SET_ADDR_W'(SET_WORD_MARKS));

  a_set_mark :
  assert property (@(posedge clk) disable iff (!armed_q) fset_core_wr_valid |-> mark_gate_en);

  a_set_mark_loads :
  assert property (@(posedge clk) disable iff (!armed_q)
    $past(fset_core_wr_valid)
    |-> ((mark_q == $past(fset_core_wr_data)) && (mark_index_q == $past(wr_index))));

  a_set_mark_holds :
  assert property (@(posedge clk) disable iff (!armed_q)
    !$past(mark_open && fset_core_wr_valid)
    |-> ({mark_slot_q, mark_index_q, mark_q, pow_index_q, mark_used_q}
         === $past({mark_slot_q, mark_index_q, mark_q, pow_index_q, mark_used_q})));

  // Check that a registered mark keeps the slot of its send cycle
  a_mark_slot :
  assert property (@(posedge clk) disable iff (!armed_q) mark_valid_q |-> (mark_slot_q == $past(
      fill_select_q
  )));

  // Check each column bank against a copy of its writes
  // Read the gate and RAM ports through the unit's hierarchy, because they sit inside its
  // generate blocks.
  for (genvar g = 0; g < COLUMN_GROUPS; g++) begin : g_column
    logic gate_en;
    logic gate_open;

    assign gate_en = u_set.g_column_group[g].u_gate_set_column.enable;
    assign gate_open = gate_en || u_set.g_column_group[g].u_gate_set_column.test_enable;

    for (genvar i = 0; i < BANKS_PER_GROUP; i++) begin : g_bank
      logic                     we;
      logic                     re;
      logic [COLUMN_ADDR_W-1:0] waddr;
      logic [COLUMN_ADDR_W-1:0] raddr;
      logic [        CRC_W-1:0] wdata;
      logic [        CRC_W-1:0] rdata;
      logic [        CRC_W-1:0] copy_q       [COLUMN_DEPTH];
      logic [ COLUMN_DEPTH-1:0] written_q;
      logic [        CRC_W-1:0] copy_read;
      logic                     copy_valid;

      assign we = u_set.g_column_group[g].g_bank[i].u_columns.we;
      assign re = u_set.g_column_group[g].g_bank[i].u_columns.re;
      assign waddr = u_set.g_column_group[g].g_bank[i].u_columns.waddr;
      assign raddr = u_set.g_column_group[g].g_bank[i].u_columns.raddr;
      assign wdata = u_set.g_column_group[g].g_bank[i].u_columns.wdata;
      assign rdata = u_set.g_column_group[g].g_bank[i].u_columns.rdata;

      // Keep every word written since reset
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) written_q <= '0;
        else if (we) written_q[waddr] <= 1'b1;
      end

      always_ff @(posedge clk) begin
        if (we) copy_q[waddr] <= wdata;
      end

      assign copy_read  = copy_q[raddr];
      assign copy_valid = written_q[raddr];

      a_set_column :
      assert property (@(posedge clk) disable iff (!armed_q) (we || re) |-> gate_en);

      a_set_column_loads :
      assert property (@(posedge clk) disable iff (!armed_q)
        $past(re && copy_valid) |-> (rdata === $past(copy_read)));

      a_set_column_holds :
      assert property (@(posedge clk) disable iff (!armed_q)
        !$past(gate_open && re) |-> (rdata === $past(rdata)));
    end
  end

  // Check the inverted marks of each slot
  for (genvar s = 0; s < SET_SLOTS; s++) begin : g_inverse
    logic gate_en;
    logic gate_open;

    assign gate_en = u_set.g_inverse[s].u_gate_set_inverse.enable;
    assign gate_open = gate_en || u_set.g_inverse[s].u_gate_set_inverse.test_enable;

    a_set_inverse :
    assert property (@(posedge clk) disable iff (!armed_q) inverse_en[s] |-> gate_en);

    a_set_inverse_holds :
    assert property (@(posedge clk) disable iff (!armed_q)
      !$past(gate_open && inverse_en[s]) |-> (inverse_q[s] === $past(inverse_q[s])));

    for (genvar i = 0; i < MARKS_PER_WORD; i++) begin : g_mark
      logic           later;
      logic           load_q;
      logic [K_W-1:0] message_q;
      logic [K_W-1:0] info_q;

      // Skip a mark that a later one of the word overwrites
      always_comb begin
        later = 1'b0;
        for (int j = 0; j < MARKS_PER_WORD; j++) begin
          if (j > i) later |= mark_used_q[j] && (mark_q[j] == mark_q[i]);
        end
      end

      always_ff @(posedge clk) begin
        load_q <= inverse_en[s] && mark_used_q[i] && !later && (mark_q[i] < K_W'(K_MAX));
        message_q <= mark_q[i];
        info_q <= {mark_index_q, 3'(i)};
      end

      a_set_inverse_loads :
      assert property (@(posedge clk) disable iff (!armed_q)
        load_q |-> (inverse_q[s][message_q] == info_q));
    end
  end

  // Check that the column reads come from a running core
  a_column_read :
  assert property (@(posedge clk) disable iff (!armed_q) node_read |-> core_gate_en);

endmodule : tk_crc_check

bind tk_crc tk_crc_check #(
    .COLUMN_GROUPS (FAST_SIZE_MAX / 8),
    .SET_SLOTS     (2)
) u_crc_check (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .core_crc_start(core_crc_start),
    .core_gate_en(core_gate_en),
    .core_path_gate_en(core_path_gate_en),
    .core_path_used(core_path_used),
    .core_gate_test(core_gate_test),
    .crc_core_halt(crc_core_halt),
    .crc_core_result(crc_core_result),
    .init_q(init_q),
    .running_q(running_q),
    .done_q(done_q),
    .end_d1_q(end_d1_q),
    .end_d2_q(end_d2_q),
    .walk_crc_end(walk_crc_end),
    .op_first(walk_crc_op_s1.valid && walk_crc_op_s1.first),
    .fold(fold),
    .fail_q(fail_q),
    .path_en(path_en),
    .node_read(u_set.node_read),
    .node_form(u_set.node_form),
    .set_flush(u_set.flush),
    .fset_core_wr_valid(u_set.fset_core_wr_valid),
    .fset_core_wr_addr(u_set.fset_core_wr_addr),
    .fset_core_wr_data(u_set.fset_core_wr_data),
    .fill_select_q(u_set.fill_select_q),
    .header_wr(u_set.header_wr),
    .header_gate_en(u_set.g_header_gate.u_gate_set_header.enable),
    .header_gate_test(u_set.g_header_gate.u_gate_set_header.test_enable),
    .header_a_prime_q(u_set.header_a_prime_q),
    .header_k_q(u_set.header_k_q),
    .header_bcast_q(u_set.header_bcast_q),
    .mark_gate_en(u_set.u_gate_set_mark.enable),
    .mark_gate_test(u_set.u_gate_set_mark.test_enable),
    .mark_valid_q(u_set.mark_valid_q),
    .mark_slot_q(u_set.mark_slot_q),
    .mark_index_q(u_set.mark_index_q),
    .mark_q(u_set.mark_q),
    .pow_index_q(u_set.pow_index_q),
    .mark_used_q(u_set.mark_used_q),
    .inverse_en(u_set.inverse_en),
    .inverse_q(u_set.inverse_q)
);
