// Turku-SCL cover points

// The cover modules of five units share this file, and each reads a few
// fields of the structures it takes.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

module tk_cover
  import tk_pkg::*;
(
  input logic                            clk,
  input logic                            rst_n,
  input logic                            res_tvalid,
  input logic                            res_tready,
  input logic [RECORD_W-1:0]             res_tdata,
  input logic                            res_tlast,
  input logic                            regs_all_hold,
  input logic                            regs_all_flush,
  input logic [CARRIERS-1:0]             llrbuf_regs_overrun,
  input logic [CARRIERS-1:0][1:0]        llrbuf_regs_input_error,
  input logic                            sched_out_reject_valid,
  input tk_reason_e                      sched_out_reject_reason,
  input logic                            sched_out_list_reject_valid,
  input logic                            out_sched_list_reject_ready,
  input tk_reason_e                      sched_out_list_reject_reason,
  input logic                            check_valid,
  input logic                            check_reject,
  input logic [CARRIER_W-1:0]            check_carrier,
  input logic [CARRIERS-1:0]             list_reject,
  input logic [CARRIERS-1:0]             entry_waiting,
  input logic [CARRIERS-1:0]             handover,
  input logic [CARRIERS-1:0]             due,
  input logic                            handover_blocked,
  input logic                            take_valid,
  input logic [CYCLE_W-1:0]              take_start,
  input logic [CYCLE_W-1:0]              take_end,
  input logic [CARRIERS-1:0][CYCLE_W-1:0] window_first_end,
  input logic [CARRIERS-1:0][CYCLE_W-1:0] window_end,
  input logic                            plan_outcome,
  input logic                            sched_out_release_valid,
  input logic                            out_sched_release_ready,
  input logic                            sched_out_release_list_reject,
  input logic [CYCLE_W-1:0]              sched_out_release_cycle,
  input logic [CYCLE_W-1:0]              release_prep_cycle,
  input logic                            out_regs_late,
  input logic                            out_sched_list_done_valid,
  input logic                            sched_rrec_valid,
  input logic                            rrec_sched_ready,
  input logic                            sched_fset_pred_valid,
  input logic                            fset_sched_pred_ready,
  input logic                            fset_sched_pred_valid,
  input tk_rm_e                          fset_sched_pred_rm,
  input logic                            fset_sched_pred_pinned,
  input logic                            sched_fset_unpin_valid,
  input logic                            sched_fset_load_valid,
  input logic                            fset_sched_load_ready,
  input logic                            sched_fset_load_pinned,
  input logic [1:0]                      sched_core_start_valid,
  input logic [1:0]                      core_sched_start_ready,
  input logic [1:0]                      core_out_done_valid,
  input tk_carrier_cfg_t [CARRIERS-1:0]  regs_all_cfg
);

  // Gate the covers with a flopped reset to keep rst_n out of synchronous logic
  logic covers_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      covers_on <= 1'b0;
    end else begin
      covers_on <= 1'b1;
    end
  end

  // Track the beat of the results stream
  logic [2:0] beat_index;
  logic beat_accept;
  logic head_accept;
  tk_record_head_t head;

  assign beat_accept = res_tvalid && res_tready;
  assign head_accept = beat_accept && beat_index == '0;
  assign head = tk_record_head_t'(res_tdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (beat_accept) begin
      beat_index <= res_tlast ? '0 : beat_index + 3'd1;
    end
  end

  // Rejection reasons
  reject_no_slot_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      sched_out_reject_valid && sched_out_reject_reason == REJECT_NO_SLOT);
  reject_late_trigger_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      sched_out_reject_valid && sched_out_reject_reason == REJECT_LATE_TRIGGER);
  reject_deadline_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      sched_out_list_reject_valid && out_sched_list_reject_ready
      && sched_out_list_reject_reason == REJECT_DEADLINE);
  reject_in_flight_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      sched_out_reject_valid && sched_out_reject_reason == REJECT_IN_FLIGHT);
  reject_window_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      sched_out_reject_valid && sched_out_reject_reason == REJECT_WINDOW);
  reject_empty_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      sched_out_reject_valid && sched_out_reject_reason == REJECT_EMPTY);
  reject_too_many_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      sched_out_reject_valid && sched_out_reject_reason == REJECT_TOO_MANY);

  // Record statuses
  record_detected_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      head_accept && head.status == STATUS_DETECTED);
  record_not_found_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      head_accept && head.status == STATUS_NOT_FOUND);
  record_screened_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      head_accept && head.status == STATUS_SCREENED);
  record_duplicate_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      head_accept && head.status == STATUS_DUPLICATE);
  record_invalid_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      head_accept && head.status == STATUS_INVALID);
  record_rejected_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      head_accept && head.status == STATUS_REJECTED);
  // Corner cases of the window rules
  logic [CARRIERS-1:0] check_here;
  logic [CARRIERS-1:0] both_rejected;
  logic [CARRIERS-1:0] both_rejected_q;

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      check_here[c] = check_reject && check_carrier == CARRIER_W'(c);
      both_rejected[c] = list_reject[c] && check_here[c] && entry_waiting[c] && !handover[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      both_rejected_q <= '0;
    end else begin
      both_rejected_q <= both_rejected;
    end
  end

  release_two_rejections_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      (both_rejected_q & handover) != '0);

  release_reject_at_plan_done_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      plan_outcome && (check_reject || list_reject != '0));

  release_check_at_list_reject_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      check_valid && list_reject[check_carrier]);

  record_rejections_counted_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      head_accept && head.status == STATUS_REJECTED && head.reject_count != '0);

  // Track hand-overs held by a window and back-to-back checks
  logic [CARRIERS-1:0] held_back_q;
  logic check_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_back_q <= '0;
      check_valid_q <= 1'b0;
    end else begin
      held_back_q <= (held_back_q | (due & {CARRIERS{handover_blocked}})) & ~handover;
      check_valid_q <= check_valid;
    end
  end

  release_reject_window_wait_c :
  cover property (@(posedge clk) disable iff (!covers_on) (held_back_q & handover) != '0);

  release_reject_counted_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      (check_here & entry_waiting & ~handover) != '0);

  release_list_reject_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      sched_out_release_valid && out_sched_release_ready && sched_out_release_list_reject
      && sched_out_release_cycle == release_prep_cycle);

  release_checks_back_to_back_c :
  cover property (@(posedge clk) disable iff (!covers_on) check_valid && check_valid_q);

  // Keep the part of each window given back at a list's rejection, to see a later take reuse it
  logic [CARRIERS-1:0] given_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] given_start_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] given_end_q;
  logic [CARRIERS-1:0] reused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      given_q <= '0;
      given_start_q <= '0;
      given_end_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (list_reject[c]) begin
          given_q[c] <= $signed(window_first_end[c] - window_end[c]) < 0;
          given_start_q[c] <= window_first_end[c];
          given_end_q[c] <= window_end[c];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      reused[c] = given_q[c] && take_valid && $signed(take_start - given_end_q[c]) < 0
                  && $signed(given_start_q[c] - take_end) < 0;
    end
  end

  release_window_reused_c :
  cover property (@(posedge clk) disable iff (!covers_on) reused != '0);

  // Invalid reasons
  invalid_k_over_e_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      head_accept && head.status == STATUS_INVALID && head.reason == INVALID_K_OVER_E);
  invalid_cce_range_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      head_accept && head.status == STATUS_INVALID && head.reason == INVALID_CCE_RANGE);
  invalid_al_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      head_accept && head.status == STATUS_INVALID && head.reason == INVALID_AL);
  invalid_size_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      head_accept && head.status == STATUS_INVALID && head.reason == INVALID_SIZE);
  invalid_incomplete_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      head_accept && head.status == STATUS_INVALID && head.reason == INVALID_INCOMPLETE);

  // Release and results stream
  record_stalled_c :
  cover property (@(posedge clk) disable iff (!covers_on) res_tvalid && !res_tready);
  record_late_c :
  cover property (@(posedge clk) disable iff (!covers_on) out_regs_late);
  release_waits_for_output_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      sched_out_release_valid && !out_sched_release_ready);
  list_done_c :
  cover property (@(posedge clk) disable iff (!covers_on) out_sched_list_done_valid);

  // Soft reset
  soft_reset_mid_record_c :
  cover property (@(posedge clk) disable iff (!covers_on) regs_all_hold && res_tvalid && !res_tready);
  soft_reset_flush_c :
  cover property (@(posedge clk) disable iff (!covers_on) regs_all_flush);

  // Input errors
  overrun_c :
  cover property (@(posedge clk) disable iff (!covers_on) llrbuf_regs_overrun != '0);
  input_error_c :
  cover property (@(posedge clk) disable iff (!covers_on) llrbuf_regs_input_error != '0);
  input_error_double_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      llrbuf_regs_input_error[0] == 2'd2 || llrbuf_regs_input_error[1] == 2'd2 ||
      llrbuf_regs_input_error[2] == 2'd2 || llrbuf_regs_input_error[3] == 2'd2);

  // Frozen-set cache and loads
  prediction_waits_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      sched_fset_pred_valid && !fset_sched_pred_ready);
  prediction_pinned_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      fset_sched_pred_valid && fset_sched_pred_pinned);
  prediction_unpinned_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      fset_sched_pred_valid && !fset_sched_pred_pinned);
  rate_match_repeat_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      fset_sched_pred_valid && fset_sched_pred_rm == RM_REPEAT);
  rate_match_puncture_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      fset_sched_pred_valid && fset_sched_pred_rm == RM_PUNCTURE);
  rate_match_shorten_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      fset_sched_pred_valid && fset_sched_pred_rm == RM_SHORTEN);
  unpin_c :
  cover property (@(posedge clk) disable iff (!covers_on) sched_fset_unpin_valid);
  load_pinned_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      sched_fset_load_valid && fset_sched_load_ready && sched_fset_load_pinned);
  load_generated_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      sched_fset_load_valid && fset_sched_load_ready && !sched_fset_load_pinned);
  load_waits_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      sched_fset_load_valid && !fset_sched_load_ready);
  rate_recovery_waits_c :
  cover property (@(posedge clk) disable iff (!covers_on) sched_rrec_valid && !rrec_sched_ready);

  // Window change of an enabled carrier
  logic [CARRIERS-1:0] enable_q;
  logic [CARRIERS-1:0][4:0] window_q;
  logic [CARRIERS-1:0] window_moved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
      window_q <= '0;
    end else begin
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        enable_q[carrier] <= regs_all_cfg[carrier].enable;
        window_q[carrier] <= {regs_all_cfg[carrier].window_base, regs_all_cfg[carrier].window_count};
      end
    end
  end

  always_comb begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      window_moved[carrier] = regs_all_cfg[carrier].enable && enable_q[carrier] &&
          {regs_all_cfg[carrier].window_base, regs_all_cfg[carrier].window_count}
          != window_q[carrier];
    end
  end

  window_change_taken_c :
  cover property (@(posedge clk) disable iff (!covers_on) window_moved != '0);

  // Both cores
  cores_start_together_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      (sched_core_start_valid & core_sched_start_ready) == 2'b11);
  cores_done_together_c :
  cover property (@(posedge clk) disable iff (!covers_on) core_out_done_valid == 2'b11);

endmodule : tk_cover

module tk_core_cover
  import tk_pkg::*;
(
  input logic         clk,
  input logic         rst_n,
  input logic         core_start,
  input tk_core_job_t sched_core_job,
  input tk_op_t       walk_core_op_s1,
  input logic [3:0]   walk_core_code_log,
  input logic         walk_core_end,
  input tk_select_t   sort_core_select,
  input logic [LIST_MAX-1:0] crc_sort_fail,
  input logic         crc_core_halt
);

  // Gate the covers with a flopped reset to keep rst_n out of synchronous logic
  logic covers_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      covers_on <= 1'b0;
    end else begin
      covers_on <= 1'b1;
    end
  end

  logic op_start;

  assign op_start = walk_core_op_s1.valid && walk_core_op_s1.first;

  // Fast-node operations
  node_rate0_c :
  cover property (@(posedge clk) disable iff (!covers_on) op_start && walk_core_op_s1.op == OP_RATE0);
  node_rep_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      op_start && walk_core_op_s1.op == OP_REP && !walk_core_op_s1.crc);
  node_rate1_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      op_start && walk_core_op_s1.op == OP_RATE1 && !walk_core_op_s1.crc);
  node_spc_c :
  cover property (@(posedge clk) disable iff (!covers_on) op_start && walk_core_op_s1.op == OP_SPC);
  node_rep_crc_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      op_start && walk_core_op_s1.op == OP_REP && walk_core_op_s1.crc);
  node_rate1_crc_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      op_start && walk_core_op_s1.op == OP_RATE1 && walk_core_op_s1.crc);

  // Leaves
  leaf_info_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      op_start && walk_core_op_s1.op == OP_LEAF_INFO && !walk_core_op_s1.crc);
  leaf_crc_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      op_start && walk_core_op_s1.op == OP_LEAF_INFO && walk_core_op_s1.crc);
  crc_erasure_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      sort_core_select.valid && sort_core_select.erase != '0);
  crc_prune_c :
  cover property (@(posedge clk) disable iff (!covers_on) crc_sort_fail != '0);

  // Early termination
  early_termination_halt_c :
  cover property (@(posedge clk) disable iff (!covers_on) $rose(crc_core_halt));

  // List sizes
  list_size_1_c :
  cover property (@(posedge clk) disable iff (!covers_on) core_start && sched_core_job.list_log == 2'd0);
  list_size_2_c :
  cover property (@(posedge clk) disable iff (!covers_on) core_start && sched_core_job.list_log == 2'd1);
  list_size_4_c :
  cover property (@(posedge clk) disable iff (!covers_on) core_start && sched_core_job.list_log == 2'd2);
  list_size_8_c :
  cover property (@(posedge clk) disable iff (!covers_on) core_start && sched_core_job.list_log == 2'd3);

  // Code lengths
  code_32_c :
  cover property (@(posedge clk) disable iff (!covers_on) walk_core_end && walk_core_code_log == 4'd5);
  code_64_c :
  cover property (@(posedge clk) disable iff (!covers_on) walk_core_end && walk_core_code_log == 4'd6);
  code_128_c :
  cover property (@(posedge clk) disable iff (!covers_on) walk_core_end && walk_core_code_log == 4'd7);
  code_256_c :
  cover property (@(posedge clk) disable iff (!covers_on) walk_core_end && walk_core_code_log == 4'd8);
  code_512_c :
  cover property (@(posedge clk) disable iff (!covers_on) walk_core_end && walk_core_code_log == 4'd9);

endmodule : tk_core_cover

module tk_regs_cover
  import tk_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                write_do,
  input logic                write_error,
  input logic                write_shadow,
  input logic                write_committed,
  input logic [CARRIERS-1:0] commit_pending,
  input logic [CARRIERS-1:0] commit_due,
  input logic [CARRIERS-1:0] swap,
  input logic                sched_regs_slot_seen,
  input logic                write_overlap,
  input logic [CARRIERS-1:0] llrbuf_regs_region_open,
  input logic [CARRIERS-1:0] sched_regs_expanding
);

  // Gate the covers with a flopped reset to keep rst_n out of synchronous logic
  logic covers_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      covers_on <= 1'b0;
    end else begin
      covers_on <= 1'b1;
    end
  end

  // Table swaps
  swap_taken_c :
  cover property (@(posedge clk) disable iff (!covers_on) swap != '0);
  swap_held_c :
  cover property (@(posedge clk) disable iff (!covers_on) (commit_due & ~swap) != '0);
  swap_after_hold_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      $past((commit_due & ~swap) != '0) && ($past(commit_due & ~swap) & swap) != '0);
  swap_held_by_region_c :
  cover property (@(posedge clk) disable iff (!rst_n) (commit_due & llrbuf_regs_region_open) != '0);
  swap_held_by_expansion_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      (commit_due & sched_regs_expanding & ~llrbuf_regs_region_open) != '0);
  commit_before_slot_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      commit_pending != '0 && !sched_regs_slot_seen);

  // Register writes
  shadow_write_refused_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      write_do && write_shadow && write_committed && write_error);
  window_overlap_refused_c :
  cover property (@(posedge clk) disable iff (!rst_n) write_do && write_overlap);
  write_refused_c :
  cover property (@(posedge clk) disable iff (!covers_on) write_do && write_error);

endmodule : tk_regs_cover

module tk_llrbuf_cover
  import tk_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic beat_accept_s0,
  input logic beat_discard_s0,
  input logic llr_tlast,
  input logic cce_cut_s0,
  input logic [CARRIERS-1:0] window_take,
  input logic [CARRIERS-1:0][1:0] target_base,
  input logic [CARRIERS-1:0][2:0] target_count,
  input logic [CARRIERS-1:0][1:0] window_base_q,
  input logic [CARRIERS-1:0][2:0] window_count_q
);

  logic [CARRIERS-1:0] window_differs;

  always_comb begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      window_differs[carrier] = {target_base[carrier], target_count[carrier]}
                             != {window_base_q[carrier], window_count_q[carrier]};
    end
  end

  // Window changes at a region boundary
  window_change_effective_c :
  cover property (@(posedge clk) disable iff (!rst_n) window_take != '0);
  window_change_waits_c :
  cover property (@(posedge clk) disable iff (!rst_n) (window_differs & ~window_take) != '0);

  // Gate the covers with a flopped reset to keep rst_n out of synchronous logic
  logic covers_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      covers_on <= 1'b0;
    end else begin
      covers_on <= 1'b1;
    end
  end

  // Input after a soft reset
  beat_discarded_c :
  cover property (@(posedge clk) disable iff (!covers_on) beat_accept_s0 && beat_discard_s0);
  discard_ends_c :
  cover property (@(posedge clk) disable iff (!covers_on)
      beat_accept_s0 && beat_discard_s0 && llr_tlast);

  // Tag change inside a CCE
  cce_cut_c :
  cover property (@(posedge clk) disable iff (!covers_on) cce_cut_s0);

endmodule : tk_llrbuf_cover

module tk_llrpe_cover
  import tk_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   wr_en,
  input logic [PE_PER_PATH-1:0] forward_a_q,
  input logic [PE_PER_PATH-1:0] forward_b_q
);

  // Gate the covers with a flopped reset to keep rst_n out of synchronous logic
  logic covers_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      covers_on <= 1'b0;
    end else begin
      covers_on <= 1'b1;
    end
  end

  // Channel rows taken from the write register
  chan_forward_a_c :
  cover property (@(posedge clk) disable iff (!covers_on) wr_en && forward_a_q != '0);
  chan_forward_b_c :
  cover property (@(posedge clk) disable iff (!covers_on) wr_en && forward_b_q != '0);

endmodule : tk_llrpe_cover

bind tk_subsys tk_cover u_subsys_cover (
  .clk                       (clk),
  .rst_n                     (rst_sync_n),
  .res_tvalid                (res_tvalid),
  .res_tready                (res_tready),
  .res_tdata                 (res_tdata),
  .res_tlast                 (res_tlast),
  .regs_all_hold             (regs_all_hold),
  .regs_all_flush            (regs_all_flush),
  .llrbuf_regs_overrun       (llrbuf_regs_overrun),
  .llrbuf_regs_input_error   (llrbuf_regs_input_error),
  .sched_out_reject_valid    (sched_out_reject_valid),
  .sched_out_reject_reason   (sched_out_reject_reason),
  .sched_out_list_reject_valid(sched_out_list_reject_valid),
  .out_sched_list_reject_ready(out_sched_list_reject_ready),
  .sched_out_list_reject_reason(sched_out_list_reject_reason),
  .check_valid               (u_sched.u_list.check_valid),
  .check_reject              (u_sched.list_check_reject_valid),
  .check_carrier             (u_sched.list_check_reject_carrier),
  .list_reject               (u_sched.list_reject_valid),
  .entry_waiting             (u_sched.u_reject.waiting_q),
  .handover                  (u_sched.release_reject_handover),
  .due                       (u_sched.reject_release_due),
  .handover_blocked          (u_sched.u_release.handover_hit_q || u_sched.u_release.handover_late),
  .take_valid                (u_sched.list_release_take_valid),
  .take_start                (u_sched.list_release_take_start),
  .take_end                  (u_sched.list_release_take_end),
  .window_first_end          (u_sched.u_release.first_end_q),
  .window_end                (u_sched.u_release.end_q),
  .plan_outcome              (u_sched.u_list.plan_outcome),
  .sched_out_release_valid   (sched_out_release_valid),
  .out_sched_release_ready   (out_sched_release_ready),
  .sched_out_release_list_reject(sched_out_release_list_reject),
  .sched_out_release_cycle   (sched_out_release_cycle),
  .release_prep_cycle        (u_sched.u_release.now_prep_q),
  .out_regs_late             (out_regs_late),
  .out_sched_list_done_valid (out_sched_list_done_valid),
  .sched_rrec_valid          (sched_rrec_valid),
  .rrec_sched_ready          (rrec_sched_ready),
  .sched_fset_pred_valid     (sched_fset_pred_valid),
  .fset_sched_pred_ready     (fset_sched_pred_ready),
  .fset_sched_pred_valid     (fset_sched_pred_valid),
  .fset_sched_pred_rm        (fset_sched_pred_rm),
  .fset_sched_pred_pinned    (fset_sched_pred_pinned),
  .sched_fset_unpin_valid    (sched_fset_unpin_valid),
  .sched_fset_load_valid     (sched_fset_load_valid),
  .fset_sched_load_ready     (fset_sched_load_ready),
  .sched_fset_load_pinned    (sched_fset_load_pinned),
  .sched_core_start_valid    (sched_core_start_valid),
  .core_sched_start_ready    (core_sched_start_ready),
  .core_out_done_valid       (core_out_done_valid),
  .regs_all_cfg              (regs_all_cfg)
);

bind tk_core tk_core_cover u_core_cover (
  .clk                (clk),
  .rst_n              (rst_n),
  .core_start         (core_start),
  .sched_core_job     (sched_core_job),
  .walk_core_op_s1    (walk_core_op_s1),
  .walk_core_code_log (walk_core_code_log),
  .walk_core_end      (walk_core_end),
  .sort_core_select   (sort_core_select),
  .crc_sort_fail      (crc_sort_fail),
  .crc_core_halt      (crc_core_halt)
);

bind tk_regs tk_regs_cover u_regs_cover (
  .clk                  (clk),
  .rst_n                (rst_n),
  .write_do             (write_do),
  .write_error          (write_error),
  .write_shadow         (!write_reg.is_global && !write_reg.active),
  .write_committed      (commit_pending[write_reg.carrier]),
  .commit_pending       (commit_pending),
  .commit_due           (commit_due),
  .swap                 (swap),
  .sched_regs_slot_seen (sched_regs_slot_seen),
  .write_overlap        (write_overlap),
  .llrbuf_regs_region_open (llrbuf_regs_region_open),
  .sched_regs_expanding (sched_regs_expanding)
);

bind tk_llrbuf tk_llrbuf_cover u_llrbuf_cover (
  .clk             (clk),
  .rst_n           (rst_n),
  .beat_accept_s0  (beat_accept_s0),
  .beat_discard_s0 (beat_discard_s0),
  .llr_tlast       (llr_tlast),
  .cce_cut_s0      (cce_cut_s0),
  .window_take     (window_take),
  .target_base     (target_base),
  .target_count    (target_count),
  .window_base_q   (window_base_q),
  .window_count_q  (window_count_q)
);

bind tk_llrpe tk_llrpe_cover u_llrpe_cover (
  .clk         (clk),
  .rst_n       (rst_n),
  .wr_en       (wr_en),
  .forward_a_q (forward_a_q),
  .forward_b_q (forward_b_q)
);
