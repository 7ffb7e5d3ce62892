// Scheduler testbench wrapper

module tk_sched_tb
  import tk_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic flush,
  input  logic tb_strobe,
  input  logic [31:0] tb_count,
  input  logic [CARRIERS*$bits(tk_carrier_cfg_t)-1:0] cfg_flat,
  input  logic [CARRIERS*8-1:0] attempt_count_flat,

  // candidate table writes
  input  logic table_we,
  input  logic [CARRIER_W-1:0] table_carrier,
  input  logic [CAND_W-1:0] table_index,
  input  logic [31:0] table_data,

  output logic [CARRIERS-1:0] sched_regs_expanding,
  output logic sched_regs_slot_start,
  output logic [31:0] sched_regs_slot_count,
  output logic [31:0] sched_regs_slot_cycle,
  output logic sched_regs_slot_seen,
  output logic [31:0] sched_all_now,
  output logic [CARRIERS-1:0] sched_regs_in_flight,
  output logic [CARRIERS-1:0] sched_regs_reject,
  output logic [1:0] sched_regs_decode,
  output logic [CARRIER_W-1:0] sched_regs_cand_carrier,
  output logic [CAND_W-1:0] sched_regs_cand_index,

  input  logic llrbuf_sched_trigger_valid,
  input  logic [CARRIER_W-1:0] llrbuf_sched_trigger_carrier,
  input  logic llrbuf_sched_trigger_bank,
  input  logic [1:0] llrbuf_sched_trigger_window_base,
  input  logic [2:0] llrbuf_sched_trigger_window_count,
  input  logic llrbuf_sched_region_valid,
  input  logic [CARRIER_W-1:0] llrbuf_sched_region_carrier,
  input  logic [BANKS*QUARTERS*QUARTER_CCES-1:0] llrbuf_sched_complete,
  output logic sched_llrbuf_done_valid,
  output logic [CARRIER_W-1:0] sched_llrbuf_done_carrier,
  output logic sched_llrbuf_done_bank,

  output logic sched_fset_pred_valid,
  input  logic fset_sched_pred_ready,
  output logic [$bits(tk_set_key_t)-1:0] sched_fset_pred_key,
  input  logic fset_sched_pred_valid,
  input  logic [3:0] fset_sched_pred_code_log,
  input  logic [1:0] fset_sched_pred_rm,
  input  logic [LIST_LOGS*COST_W-1:0] fset_sched_pred_cycles,
  input  logic [1:0] fset_sched_pred_entry,
  input  logic fset_sched_pred_pinned,
  output logic sched_fset_unpin_valid,
  output logic [1:0] sched_fset_unpin_entry,
  output logic sched_fset_load_valid,
  input  logic fset_sched_load_ready,
  output logic sched_fset_load_core,
  output logic [$bits(tk_set_key_t)-1:0] sched_fset_load_key,
  output logic [1:0] sched_fset_load_entry,
  output logic sched_fset_load_pinned,
  input  logic fset_sched_load_done,

  output logic sched_rrec_valid,
  input  logic rrec_sched_ready,
  output logic [$bits(tk_rrec_job_t)-1:0] sched_rrec_job,
  input  logic rrec_sched_done,

  output logic [1:0] sched_core_start_valid,
  input  logic [1:0] core_sched_start_ready,
  output logic [2*$bits(tk_core_job_t)-1:0] sched_core_job,
  input  logic [1:0] core_sched_busy,
  output logic [1:0] sched_core_pending,
  output logic tb_job_per_core,

  output logic sched_out_ctx_valid,
  output logic [CARRIER_W-1:0] sched_out_ctx_carrier,
  output logic [$bits(tk_list_ctx_t)-1:0] sched_out_ctx,
  output logic sched_out_reject_valid,
  output logic [CARRIER_W-1:0] sched_out_reject_carrier,
  output logic [3:0] sched_out_reject_reason,
  output logic [31:0] sched_out_reject_timestamp,
  output logic [1:0] sched_out_reject_list_log,
  output logic sched_out_list_reject_valid,
  input  logic out_sched_list_reject_ready,
  output logic [CARRIER_W-1:0] sched_out_list_reject_carrier,
  output logic [3:0] sched_out_list_reject_reason,
  output logic [31:0] sched_out_list_reject_timestamp,
  output logic [1:0] sched_out_list_reject_list_log,
  output logic sched_out_release_valid,
  input  logic out_sched_release_ready,
  output logic [CARRIER_W-1:0] sched_out_release_carrier,
  output logic [ATTEMPT_W-1:0] sched_out_release_attempt,
  output logic [$bits(tk_attempt_t)-1:0] sched_out_release_fields,
  output logic sched_out_release_last,
  output logic sched_out_release_reject,
  output logic sched_out_release_list_reject,
  output logic [31:0] sched_out_release_cycle,
  input  logic out_sched_list_done_valid,
  input  logic [CARRIER_W-1:0] out_sched_list_done_carrier,
  output logic [31:0] tb_pulses
);

  tk_carrier_cfg_t [CARRIERS-1:0] regs_all_cfg;
  tk_cand_t regs_sched_cand;
  tk_cand_t cand_table [CARRIERS][CAND_MAX];
  tk_set_key_t pred_key, load_key;
  tk_rrec_job_t rrec_job;
  logic [2*$bits(tk_core_job_t)-1:0] core_jobs;
  tk_list_ctx_t out_ctx;
  tk_attempt_t release_fields;
  tk_reason_e reject_reason, list_reject_reason;
  tk_rm_e pred_rm;

  assign regs_all_cfg = cfg_flat;
  assign pred_rm = tk_rm_e'(fset_sched_pred_rm);

  // Answer candidate reads in the same cycle
  always_ff @(posedge clk) begin
    if (table_we) cand_table[table_carrier][table_index] <= table_data;
  end
  assign regs_sched_cand = (sched_regs_cand_index < CAND_MAX)
                           ? cand_table[sched_regs_cand_carrier][sched_regs_cand_index] : '0;

  // Count event pulses for checks across idle gaps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tb_pulses <= '0;
    else if (sched_out_ctx_valid || sched_out_reject_valid || sched_out_list_reject_valid
             || sched_llrbuf_done_valid
             || sched_fset_unpin_valid || |sched_regs_reject || |sched_regs_decode
             || sched_regs_slot_start || |sched_regs_expanding)
      tb_pulses <= tb_pulses + 1'b1;
  end

  assign sched_fset_pred_key = pred_key;
  assign sched_fset_load_key = load_key;
  assign sched_rrec_job = rrec_job;
  assign sched_core_job = core_jobs;
  assign sched_out_ctx = out_ctx;
  assign sched_out_release_fields = release_fields;
  assign sched_out_reject_reason = reject_reason;
  assign sched_out_list_reject_reason = list_reject_reason;

  // Report the core job layout to the test
  // A scheduler with one shared job bus drives only the lower half of core_jobs.
  initial tb_job_per_core = ($bits(dut.sched_core_job) == 2 * $bits(tk_core_job_t));

  tk_sched dut (
    .clk, .rst_n, .flush, .tb_strobe, .tb_count, .regs_all_cfg,
    .regs_sched_attempt_count(attempt_count_flat),
    .sched_regs_cand_carrier, .sched_regs_cand_index, .regs_sched_cand,
    .sched_regs_expanding, .sched_regs_slot_start, .sched_regs_slot_count,
    .sched_regs_slot_cycle, .sched_regs_slot_seen, .sched_all_now,
    .sched_regs_in_flight, .sched_regs_reject, .sched_regs_decode,
    .llrbuf_sched_trigger_valid, .llrbuf_sched_trigger_carrier, .llrbuf_sched_trigger_bank,
    .llrbuf_sched_trigger_window_base, .llrbuf_sched_trigger_window_count,
    .llrbuf_sched_region_valid, .llrbuf_sched_region_carrier, .llrbuf_sched_complete,
    .sched_llrbuf_done_valid, .sched_llrbuf_done_carrier, .sched_llrbuf_done_bank,
    .sched_fset_pred_valid, .fset_sched_pred_ready, .sched_fset_pred_key(pred_key),
    .fset_sched_pred_valid, .fset_sched_pred_code_log, .fset_sched_pred_rm(pred_rm),
    .fset_sched_pred_cycles, .fset_sched_pred_entry, .fset_sched_pred_pinned,
    .sched_fset_unpin_valid, .sched_fset_unpin_entry,
    .sched_fset_load_valid, .fset_sched_load_ready, .sched_fset_load_core,
    .sched_fset_load_key(load_key), .sched_fset_load_entry, .sched_fset_load_pinned,
    .fset_sched_load_done,
    .sched_rrec_valid, .rrec_sched_ready, .sched_rrec_job(rrec_job), .rrec_sched_done,
    .sched_core_start_valid, .core_sched_start_ready, .sched_core_job(core_jobs),
    .core_sched_busy, .sched_core_pending,
    .sched_out_ctx_valid, .sched_out_ctx_carrier, .sched_out_ctx(out_ctx),
    .sched_out_reject_valid, .sched_out_reject_carrier,
    .sched_out_reject_reason(reject_reason), .sched_out_reject_timestamp,
    .sched_out_reject_list_log,
    .sched_out_list_reject_valid, .out_sched_list_reject_ready, .sched_out_list_reject_carrier,
    .sched_out_list_reject_reason(list_reject_reason), .sched_out_list_reject_timestamp,
    .sched_out_list_reject_list_log,
    .sched_out_release_valid, .out_sched_release_ready, .sched_out_release_carrier,
    .sched_out_release_attempt, .sched_out_release_fields(release_fields),
    .sched_out_release_last, .sched_out_release_reject, .sched_out_release_list_reject,
    .sched_out_release_cycle,
    .out_sched_list_done_valid, .out_sched_list_done_carrier
  );

endmodule
