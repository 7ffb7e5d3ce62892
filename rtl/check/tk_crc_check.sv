// CRC unit gating checks

module tk_crc_check
  import tk_pkg::*;
#(
    parameter int COLUMN_GROUPS = 1,
    parameter int SET_SLOTS = 2
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    flush,
    input logic                                                    core_crc_start,
    input logic                                                    core_crc_early_term,
    input logic            [        RNTIS-1:0]                     core_crc_rnti_mask,
    input logic            [        RNTIS-1:0][RNTI_W-1:0]         core_crc_rnti,
    input logic                                                    core_gate_en,
    input logic            [     LIST_MAX-1:0]                     core_path_gate_en,
    input logic            [     LIST_MAX-1:0]                     core_path_used,
    input logic                                                    core_gate_test,
    input logic                                                    crc_core_halt,
    input tk_core_result_t                                         crc_core_result,
    input logic                                                    init_q,
    input logic                                                    running_q,
    input logic                                                    early_term_q,
    input logic            [        RNTIS-1:0]                     rnti_mask_q,
    input logic            [        RNTIS-1:0][RNTI_W-1:0]         rnti_q,
    input logic                                                    done_q,
    input logic                                                    end_d1_q,
    input logic                                                    end_d2_q,
    input logic                                                    walk_crc_end,
    input logic                                                    op_first,
    input logic                                                    fold,
    input logic                                                    state_write,
    input logic            [     LIST_MAX-1:0]                     fail_q,
    input logic            [     LIST_MAX-1:0]                     path_en,
    input logic                                                    node_read,
    input logic                                                    node_form,
    input logic                                                    fset_core_wr_valid,
    input logic                                                    header_wr,
    input logic                                                    header_en,
    input logic                                                    mark_wr,
    input logic                                                    mark_valid_q,
    input logic                                                    mark_slot_q,
    input logic                                                    fill_select_q,
    input logic            [COLUMN_GROUPS-1:0]                     column_wr,
    input logic            [    SET_SLOTS-1:0]                     inverse_en
);

  localparam int JOB_W = 1 + RNTIS + RNTIS * RNTI_W;

  logic armed_q = 1'b0;
  logic core_en;
  logic gate_closed_q;
  logic [JOB_W-1:0] job_q;

  // Arm the checks after reset.
  // The flag starts at 0, because a run from a random state whose reset input is already
  // low gives no falling edge, and its flip-flops take their reset values only at the
  // first clock edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed_q <= 1'b0;
    else armed_q <= 1'b1;
  end

  // Collect the enables on the core clock
  assign core_en = flush || core_crc_start || init_q || done_q || op_first || fold || (|fail_q)
                   || walk_crc_end || end_d1_q || end_d2_q || running_q || node_form;

  // Check the core clock enables
  a_core_gate :
  assert property (@(posedge clk) disable iff (!armed_q) core_en |-> core_gate_en);

  // Check that the result holds while the core clock is stopped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gate_closed_q <= 1'b0;
    else gate_closed_q <= !core_gate_en && !core_gate_test;
  end

  a_result_held :
  assert property (@(posedge clk) disable iff (!armed_q) gate_closed_q |-> $stable(
      crc_core_result
  ));

  // Keep the job word of each start
  always_ff @(posedge clk) begin
    if (core_crc_start && !flush) job_q <= {core_crc_early_term, core_crc_rnti_mask, core_crc_rnti};
  end

  // Check the RNTI settings of an attempt
  a_start_idle :
  assert property (@(posedge clk) disable iff (!armed_q) core_crc_start |-> !running_q);

  a_job_settings :
  assert property (@(posedge clk) disable iff (!armed_q)
    running_q |-> ({early_term_q, rnti_mask_q, rnti_q} == job_q));

  a_job_read_running :
  assert property (@(posedge clk) disable iff (!armed_q)
    (init_q || fold || state_write) |-> running_q);

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_slot
    // Check the path clock of every slot
    a_path_gate :
    assert property (@(posedge clk) disable iff (!armed_q)
      path_en[l] |-> core_path_gate_en[l]);

    // Check that unused and halted slots stay quiet
    a_unused_quiet :
    assert property (@(posedge clk) disable iff (!armed_q)
      !core_path_used[l] |-> !path_en[l]);

    a_halt_quiet :
    assert property (@(posedge clk) disable iff (!armed_q)
      crc_core_halt |-> !path_en[l]);

  end

  // Check that a registered mark keeps the slot of its send cycle
  a_mark_slot :
  assert property (@(posedge clk) disable iff (!armed_q) mark_valid_q |-> (mark_slot_q == $past(
      fill_select_q
  )));

  // Check that each set-image gate is open for every write of its group
  a_set_header :
  assert property (@(posedge clk) disable iff (!armed_q) (header_wr || flush) |-> header_en);

  a_set_mark :
  assert property (@(posedge clk) disable iff (!armed_q) mark_wr |-> fset_core_wr_valid);

  for (genvar g = 0; g < COLUMN_GROUPS; g++) begin : g_column
    a_set_column :
    assert property (@(posedge clk) disable iff (!armed_q) column_wr[g] |-> mark_valid_q);
  end

  for (genvar s = 0; s < SET_SLOTS; s++) begin : g_inverse
    a_set_inverse :
    assert property (@(posedge clk) disable iff (!armed_q) inverse_en[s] |-> mark_valid_q);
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
    .core_crc_early_term(core_crc_job.early_term),
    .core_crc_rnti_mask(core_crc_job.rnti_mask),
    .core_crc_rnti(core_crc_job.rnti),
    .core_gate_en(core_gate_en),
    .core_path_gate_en(core_path_gate_en),
    .core_path_used(core_path_used),
    .core_gate_test(core_gate_test),
    .crc_core_halt(crc_core_halt),
    .crc_core_result(crc_core_result),
    .init_q(init_q),
    .running_q(running_q),
    .early_term_q(early_term_q),
    .rnti_mask_q(rnti_mask_q),
    .rnti_q(rnti_q),
    .done_q(done_q),
    .end_d1_q(end_d1_q),
    .end_d2_q(end_d2_q),
    .walk_crc_end(walk_crc_end),
    .op_first(walk_crc_op_s1.valid && walk_crc_op_s1.first),
    .fold(fold),
    .state_write(state_write),
    .fail_q(fail_q),
    .path_en(path_en),
    .node_read(u_set.node_read),
    .node_form(u_set.node_form),
    .fset_core_wr_valid(fset_core_wr_valid),
    .header_wr(u_set.header_wr),
    .header_en(u_set.header_en),
    .mark_wr(u_set.mark_wr),
    .mark_valid_q(u_set.mark_valid_q),
    .mark_slot_q(u_set.mark_slot_q),
    .fill_select_q(u_set.fill_select_q),
    .column_wr(u_set.column_wr),
    .inverse_en(u_set.inverse_en)
);
