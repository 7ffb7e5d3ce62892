// Deadline scheduler

module tk_sched
  import tk_pkg::*;
(
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  logic                                      flush,
  input  logic                                      tb_strobe,
  input  logic [31:0]                               tb_count,
  input  tk_carrier_cfg_t [CARRIERS-1:0]            regs_all_cfg,
  output logic [CARRIER_W-1:0]                      sched_regs_cand_carrier,
  output logic [CAND_W-1:0]                         sched_regs_cand_index,
  input  tk_cand_t                                  regs_sched_cand,
  input  logic [CARRIERS-1:0][7:0]                  regs_sched_attempt_count,
  output logic [CARRIERS-1:0]                       sched_regs_expanding,
  output logic                                      sched_regs_slot_start,
  output logic [31:0]                               sched_regs_slot_count,
  output logic [CYCLE_W-1:0]                        sched_regs_slot_cycle,
  output logic                                      sched_regs_slot_seen,
  output logic [CYCLE_W-1:0]                        sched_all_now,
  output logic [CARRIERS-1:0]                       sched_regs_in_flight,
  output logic [CARRIERS-1:0]                       sched_regs_reject,
  output logic [1:0]                                sched_regs_decode,
  input  logic                                      llrbuf_sched_trigger_valid,
  input  logic [CARRIER_W-1:0]                      llrbuf_sched_trigger_carrier,
  input  logic                                      llrbuf_sched_trigger_bank,
  input  logic [1:0]                                llrbuf_sched_trigger_window_base,
  input  logic [2:0]                                llrbuf_sched_trigger_window_count,
  input  logic                                      llrbuf_sched_region_valid,
  input  logic [CARRIER_W-1:0]                      llrbuf_sched_region_carrier,
  input  logic [BANKS-1:0][QUARTERS*QUARTER_CCES-1:0] llrbuf_sched_complete,
  output logic                                      sched_llrbuf_done_valid,
  output logic [CARRIER_W-1:0]                      sched_llrbuf_done_carrier,
  output logic                                      sched_llrbuf_done_bank,
  output logic                                      sched_fset_pred_valid,
  input  logic                                      fset_sched_pred_ready,
  output tk_set_key_t                               sched_fset_pred_key,
  input  logic                                      fset_sched_pred_valid,
  input  logic [3:0]                                fset_sched_pred_code_log,
  input  tk_rm_e                                    fset_sched_pred_rm,
  input  logic [LIST_LOGS-1:0][COST_W-1:0]          fset_sched_pred_cycles,
  input  logic [1:0]                                fset_sched_pred_entry,
  input  logic                                      fset_sched_pred_pinned,
  output logic                                      sched_fset_unpin_valid,
  output logic [1:0]                                sched_fset_unpin_entry,
  output logic                                      sched_fset_load_valid,
  input  logic                                      fset_sched_load_ready,
  output logic                                      sched_fset_load_core,
  output tk_set_key_t                               sched_fset_load_key,
  output logic [1:0]                                sched_fset_load_entry,
  output logic                                      sched_fset_load_pinned,
  input  logic                                      fset_sched_load_done,
  output logic                                      sched_rrec_valid,
  input  logic                                      rrec_sched_ready,
  output tk_rrec_job_t                              sched_rrec_job,
  input  logic                                      rrec_sched_done,
  output logic [1:0]                                sched_core_start_valid,
  input  logic [1:0]                                core_sched_start_ready,
  output tk_core_job_t [1:0]                        sched_core_job,
  input  logic [1:0]                                core_sched_busy,
  output logic [1:0]                                sched_core_pending,
  output logic                                      sched_out_ctx_valid,
  output logic [CARRIER_W-1:0]                      sched_out_ctx_carrier,
  output tk_list_ctx_t                              sched_out_ctx,
  output logic                                      sched_out_reject_valid,
  output logic [CARRIER_W-1:0]                      sched_out_reject_carrier,
  output tk_reason_e                                sched_out_reject_reason,
  output logic [31:0]                               sched_out_reject_timestamp,
  output logic [1:0]                                sched_out_reject_list_log,
  output logic                                      sched_out_list_reject_valid,
  input  logic                                      out_sched_list_reject_ready,
  output logic [CARRIER_W-1:0]                      sched_out_list_reject_carrier,
  output tk_reason_e                                sched_out_list_reject_reason,
  output logic [31:0]                               sched_out_list_reject_timestamp,
  output logic [1:0]                                sched_out_list_reject_list_log,
  output logic                                      sched_out_release_valid,
  input  logic                                      out_sched_release_ready,
  output logic [CARRIER_W-1:0]                      sched_out_release_carrier,
  output logic [ATTEMPT_W-1:0]                      sched_out_release_attempt,
  output tk_attempt_t                               sched_out_release_fields,
  output logic                                      sched_out_release_last,
  output logic                                      sched_out_release_reject,
  output logic                                      sched_out_release_list_reject,
  output logic [CYCLE_W-1:0]                        sched_out_release_cycle,
  input  logic                                      out_sched_list_done_valid,
  input  logic [CARRIER_W-1:0]                      out_sched_list_done_carrier
);

  // Attempt memory word
  typedef struct packed {
    logic [2:0] spare;
    tk_rm_e rm;
    logic [3:0] code_log;
    logic [1:0] entry;
    logic pinned;
    tk_attempt_t attempt;
  } word_t;

  localparam int unsigned WordW = $bits(word_t);

  // Timebase, region slots and list-done merge
  logic [CYCLE_W-1:0] now_q;
  logic [CARRIERS-1:0] region_seen;
  logic [CARRIERS-1:0][CYCLE_W-1:0] region_cycle;
  logic [CARRIERS-1:0][31:0] region_count;
  logic [CARRIERS*BANKS-1:0] list_top_done_mask;
  logic dispatch_top_done_valid;
  logic [CARRIER_W-1:0] dispatch_top_done_carrier;
  logic dispatch_top_done_bank;

  tk_sched_base u_base (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .tb_strobe(tb_strobe),
    .tb_count(tb_count),
    .now(now_q),
    .sched_regs_slot_start(sched_regs_slot_start),
    .sched_regs_slot_count(sched_regs_slot_count),
    .sched_regs_slot_cycle(sched_regs_slot_cycle),
    .sched_regs_slot_seen(sched_regs_slot_seen),
    .llrbuf_sched_region_valid(llrbuf_sched_region_valid),
    .llrbuf_sched_region_carrier(llrbuf_sched_region_carrier),
    .region_seen(region_seen),
    .region_cycle(region_cycle),
    .region_count(region_count),
    .list_top_done_mask(list_top_done_mask),
    .dispatch_top_done_valid(dispatch_top_done_valid),
    .dispatch_top_done_carrier(dispatch_top_done_carrier),
    .dispatch_top_done_bank(dispatch_top_done_bank),
    .sched_llrbuf_done_valid(sched_llrbuf_done_valid),
    .sched_llrbuf_done_carrier(sched_llrbuf_done_carrier),
    .sched_llrbuf_done_bank(sched_llrbuf_done_bank)
  );

  assign sched_all_now = now_q;

  // Attempt memory requesters, planner first and dispatch second
  logic plan_mem_req;
  logic [STORE_ADDR_W-1:0] plan_mem_addr;
  logic release_mem_req;
  logic [STORE_ADDR_W-1:0] release_mem_addr;
  logic dispatch_mem_req;
  logic [STORE_ADDR_W-1:0] dispatch_mem_addr;
  logic expand_mem_req;
  logic [STORE_ADDR_W-1:0] expand_mem_addr;
  tk_attempt_t expand_mem_attempt;
  logic expand_mem_pinned;
  logic [1:0] expand_mem_entry;
  logic [3:0] expand_mem_code_log;
  tk_rm_e expand_mem_rm;
  logic mem_plan_grant;
  logic mem_release_grant;
  logic mem_dispatch_grant;
  logic mem_expand_grant;
  logic mem_en;
  logic mem_we;
  logic [STORE_ADDR_W-1:0] mem_addr;
  word_t mem_wdata;
  word_t mem_rdata;
  logic [WordW-1:0] mem_rdata_raw;

  assign mem_plan_grant = plan_mem_req;
  assign mem_dispatch_grant = dispatch_mem_req && !plan_mem_req;
  assign mem_release_grant = release_mem_req && !plan_mem_req && !dispatch_mem_req;
  assign mem_expand_grant = expand_mem_req && !plan_mem_req && !dispatch_mem_req
                            && !release_mem_req;

  always_comb begin
    mem_en = plan_mem_req || release_mem_req || dispatch_mem_req || expand_mem_req;
    mem_we = mem_expand_grant;
    mem_addr = expand_mem_addr;
    if (mem_plan_grant) begin
      mem_addr = plan_mem_addr;
    end else if (mem_dispatch_grant) begin
      mem_addr = dispatch_mem_addr;
    end else if (mem_release_grant) begin
      mem_addr = release_mem_addr;
    end
    mem_wdata = '{
      spare: '0,
      rm: expand_mem_rm,
      code_log: expand_mem_code_log,
      entry: expand_mem_entry,
      pinned: expand_mem_pinned,
      attempt: expand_mem_attempt
    };
  end

  tk_ram_sp #(
    .WIDTH(WordW),
    .DEPTH(STORE_ENTRIES)
  ) u_attempt_mem (
    .clk(clk),
    .en(mem_en),
    .we(mem_we),
    .addr(mem_addr),
    .wdata(mem_wdata),
    .rdata(mem_rdata_raw)
  );

  assign mem_rdata = word_t'(mem_rdata_raw);

  // Unit links
  logic [CARRIERS-1:0] release_list_busy;
  logic release_list_window_hit;
  logic list_release_probe_valid;
  logic [CYCLE_W-1:0] list_release_probe_start;
  logic [CYCLE_W-1:0] list_release_probe_end;
  logic list_release_take_valid;
  logic [CARRIER_W-1:0] list_release_take_carrier;
  logic [CYCLE_W-1:0] list_release_take_start;
  logic [CYCLE_W-1:0] list_release_take_end;
  logic [CYCLE_W-1:0] list_release_take_first_end;
  logic [ATTEMPT_W:0] list_release_take_count;
  logic [CARRIERS-1:0] list_release_cut;
  logic [CARRIERS-1:0] reject_release_due;
  logic [CARRIERS-1:0] release_reject_handover;
  logic list_check_reject_valid;
  logic [CARRIER_W-1:0] list_check_reject_carrier;
  tk_reason_e list_check_reject_reason;
  logic [CYCLE_W-1:0] list_check_reject_base;
  logic [31:0] list_check_reject_timestamp;
  logic [1:0] list_check_reject_list_log;
  logic [CARRIERS-1:0] list_reject_valid;
  tk_reason_e [CARRIERS-1:0] list_reject_reason;
  logic [CARRIERS-1:0][31:0] list_reject_timestamp;
  logic [CARRIERS-1:0][1:0] list_reject_list_log;
  logic list_expand_idle;
  logic list_expand_load;
  logic list_expand_walk;
  logic list_expand_abort;
  logic list_expand_unpin;
  logic [CARRIER_W-1:0] list_expand_carrier;
  logic list_expand_bank;
  logic [1:0] list_expand_window_base;
  logic [2:0] list_expand_window_count;
  logic expand_list_walk_done;
  logic expand_list_drained;
  logic [ATTEMPT_W:0] expand_list_attempt_count;
  logic [ATTEMPT_W:0] expand_list_valid_count;
  logic [ATTEMPT_MAX-1:0] expand_list_valid_map;
  logic expand_list_pinned;
  tk_mode_e expand_list_mode;
  tk_carrier_cfg_t expand_list_cfg;
  logic list_plan_start;
  logic list_plan_abort;
  logic [ATTEMPT_W:0] list_plan_count;
  logic [ATTEMPT_MAX-1:0] list_plan_valid_map;
  logic [CYCLE_W-1:0] list_plan_deadline;
  logic [CARRIER_W-1:0] list_plan_carrier;
  logic list_plan_commit;
  logic plan_list_done;
  logic plan_list_miss;
  logic [ATTEMPT_MAX-1:0] plan_list_core_map;
  logic list_dispatch_admit;
  logic [CARRIER_W-1:0] list_dispatch_carrier;
  logic [ATTEMPT_MAX-1:0] list_dispatch_valid_map;
  logic [ATTEMPT_W:0] list_dispatch_count;
  logic [ATTEMPT_MAX-1:0] list_dispatch_core_map;
  tk_list_ctx_t list_dispatch_ctx;
  logic list_dispatch_bank;
  logic plan_check_valid;
  logic [CARRIER_W-1:0] plan_check_carrier;
  logic [ATTEMPT_W-1:0] plan_check_attempt;
  logic [CYCLE_W-1:0] plan_check_start;
  logic plan_check_core;

  tk_sched_list u_list (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .now(now_q),
    .region_seen(region_seen),
    .region_cycle(region_cycle),
    .region_count(region_count),
    .regs_all_cfg(regs_all_cfg),
    .regs_sched_attempt_count(regs_sched_attempt_count),
    .sched_regs_expanding(sched_regs_expanding),
    .sched_regs_in_flight(sched_regs_in_flight),
    .llrbuf_sched_trigger_valid(llrbuf_sched_trigger_valid),
    .llrbuf_sched_trigger_carrier(llrbuf_sched_trigger_carrier),
    .llrbuf_sched_trigger_bank(llrbuf_sched_trigger_bank),
    .llrbuf_sched_trigger_window_base(llrbuf_sched_trigger_window_base),
    .llrbuf_sched_trigger_window_count(llrbuf_sched_trigger_window_count),
    .sched_out_ctx_valid(sched_out_ctx_valid),
    .sched_out_ctx_carrier(sched_out_ctx_carrier),
    .sched_out_ctx(sched_out_ctx),
    .list_expand_idle(list_expand_idle),
    .list_expand_load(list_expand_load),
    .list_expand_walk(list_expand_walk),
    .list_expand_abort(list_expand_abort),
    .list_expand_unpin(list_expand_unpin),
    .list_expand_carrier(list_expand_carrier),
    .list_expand_bank(list_expand_bank),
    .list_expand_window_base(list_expand_window_base),
    .list_expand_window_count(list_expand_window_count),
    .expand_list_walk_done(expand_list_walk_done),
    .expand_list_drained(expand_list_drained),
    .expand_list_attempt_count(expand_list_attempt_count),
    .expand_list_valid_count(expand_list_valid_count),
    .expand_list_valid_map(expand_list_valid_map),
    .expand_list_pinned(expand_list_pinned),
    .expand_list_mode(expand_list_mode),
    .expand_list_cfg(expand_list_cfg),
    .release_list_busy(release_list_busy),
    .release_list_window_hit(release_list_window_hit),
    .list_release_probe_valid(list_release_probe_valid),
    .list_release_probe_start(list_release_probe_start),
    .list_release_probe_end(list_release_probe_end),
    .list_release_take_valid(list_release_take_valid),
    .list_release_take_carrier(list_release_take_carrier),
    .list_release_take_start(list_release_take_start),
    .list_release_take_end(list_release_take_end),
    .list_release_take_first_end(list_release_take_first_end),
    .list_release_take_count(list_release_take_count),
    .list_release_cut(list_release_cut),
    .list_plan_start(list_plan_start),
    .list_plan_abort(list_plan_abort),
    .list_plan_count(list_plan_count),
    .list_plan_valid_map(list_plan_valid_map),
    .list_plan_deadline(list_plan_deadline),
    .list_plan_carrier(list_plan_carrier),
    .list_plan_commit(list_plan_commit),
    .plan_list_done(plan_list_done),
    .plan_list_miss(plan_list_miss),
    .plan_list_core_map(plan_list_core_map),
    .list_dispatch_admit(list_dispatch_admit),
    .list_dispatch_carrier(list_dispatch_carrier),
    .list_dispatch_valid_map(list_dispatch_valid_map),
    .list_dispatch_count(list_dispatch_count),
    .list_dispatch_core_map(list_dispatch_core_map),
    .list_dispatch_ctx(list_dispatch_ctx),
    .list_dispatch_bank(list_dispatch_bank),
    .list_check_reject_valid(list_check_reject_valid),
    .list_check_reject_carrier(list_check_reject_carrier),
    .list_check_reject_reason(list_check_reject_reason),
    .list_check_reject_base(list_check_reject_base),
    .list_check_reject_timestamp(list_check_reject_timestamp),
    .list_check_reject_list_log(list_check_reject_list_log),
    .list_reject_valid(list_reject_valid),
    .list_reject_reason(list_reject_reason),
    .list_reject_timestamp(list_reject_timestamp),
    .list_reject_list_log(list_reject_list_log),
    .list_top_done_mask(list_top_done_mask)
  );

  tk_sched_reject u_reject (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .now(now_q),
    .list_check_reject_valid(list_check_reject_valid),
    .list_check_reject_carrier(list_check_reject_carrier),
    .list_check_reject_reason(list_check_reject_reason),
    .list_check_reject_base(list_check_reject_base),
    .list_check_reject_timestamp(list_check_reject_timestamp),
    .list_check_reject_list_log(list_check_reject_list_log),
    .list_reject_valid(list_reject_valid),
    .list_reject_reason(list_reject_reason),
    .list_reject_timestamp(list_reject_timestamp),
    .list_reject_list_log(list_reject_list_log),
    .release_reject_handover(release_reject_handover),
    .reject_release_due(reject_release_due),
    .sched_out_reject_valid(sched_out_reject_valid),
    .sched_out_reject_carrier(sched_out_reject_carrier),
    .sched_out_reject_reason(sched_out_reject_reason),
    .sched_out_reject_timestamp(sched_out_reject_timestamp),
    .sched_out_reject_list_log(sched_out_reject_list_log),
    .sched_out_list_reject_valid(sched_out_list_reject_valid),
    .out_sched_list_reject_ready(out_sched_list_reject_ready),
    .sched_out_list_reject_carrier(sched_out_list_reject_carrier),
    .sched_out_list_reject_reason(sched_out_list_reject_reason),
    .sched_out_list_reject_timestamp(sched_out_list_reject_timestamp),
    .sched_out_list_reject_list_log(sched_out_list_reject_list_log),
    .sched_regs_reject(sched_regs_reject)
  );

  tk_sched_expand u_expand (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .regs_all_cfg(regs_all_cfg),
    .sched_regs_cand_carrier(sched_regs_cand_carrier),
    .sched_regs_cand_index(sched_regs_cand_index),
    .regs_sched_cand(regs_sched_cand),
    .sched_fset_pred_valid(sched_fset_pred_valid),
    .fset_sched_pred_ready(fset_sched_pred_ready),
    .sched_fset_pred_key(sched_fset_pred_key),
    .fset_sched_pred_valid(fset_sched_pred_valid),
    .fset_sched_pred_code_log(fset_sched_pred_code_log),
    .fset_sched_pred_rm(fset_sched_pred_rm),
    .fset_sched_pred_cycles(fset_sched_pred_cycles),
    .fset_sched_pred_entry(fset_sched_pred_entry),
    .fset_sched_pred_pinned(fset_sched_pred_pinned),
    .sched_fset_unpin_valid(sched_fset_unpin_valid),
    .sched_fset_unpin_entry(sched_fset_unpin_entry),
    .list_expand_idle(list_expand_idle),
    .list_expand_load(list_expand_load),
    .list_expand_walk(list_expand_walk),
    .list_expand_abort(list_expand_abort),
    .list_expand_unpin(list_expand_unpin),
    .list_expand_carrier(list_expand_carrier),
    .list_expand_bank(list_expand_bank),
    .list_expand_window_base(list_expand_window_base),
    .list_expand_window_count(list_expand_window_count),
    .llrbuf_sched_complete(llrbuf_sched_complete),
    .expand_list_walk_done(expand_list_walk_done),
    .expand_list_drained(expand_list_drained),
    .expand_list_attempt_count(expand_list_attempt_count),
    .expand_list_valid_count(expand_list_valid_count),
    .expand_list_valid_map(expand_list_valid_map),
    .expand_list_pinned(expand_list_pinned),
    .expand_list_mode(expand_list_mode),
    .expand_list_cfg(expand_list_cfg),
    .expand_mem_req(expand_mem_req),
    .expand_mem_addr(expand_mem_addr),
    .expand_mem_attempt(expand_mem_attempt),
    .expand_mem_pinned(expand_mem_pinned),
    .expand_mem_entry(expand_mem_entry),
    .expand_mem_code_log(expand_mem_code_log),
    .expand_mem_rm(expand_mem_rm),
    .mem_expand_grant(mem_expand_grant)
  );

  tk_sched_plan u_plan (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .now(now_q),
    .list_plan_start(list_plan_start),
    .list_plan_abort(list_plan_abort),
    .list_plan_count(list_plan_count),
    .list_plan_valid_map(list_plan_valid_map),
    .list_plan_deadline(list_plan_deadline),
    .list_plan_carrier(list_plan_carrier),
    .list_plan_commit(list_plan_commit),
    .plan_list_done(plan_list_done),
    .plan_list_miss(plan_list_miss),
    .plan_list_core_map(plan_list_core_map),
    .plan_mem_req(plan_mem_req),
    .plan_mem_addr(plan_mem_addr),
    .mem_plan_attempt(mem_rdata.attempt),
    .mem_plan_pinned(mem_rdata.pinned),
    .mem_plan_code_log(mem_rdata.code_log),
    .plan_check_valid(plan_check_valid),
    .plan_check_carrier(plan_check_carrier),
    .plan_check_attempt(plan_check_attempt),
    .plan_check_start(plan_check_start),
    .plan_check_core(plan_check_core)
  );

  tk_sched_dispatch u_dispatch (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .now(now_q),
    .list_dispatch_admit(list_dispatch_admit),
    .list_dispatch_carrier(list_dispatch_carrier),
    .list_dispatch_valid_map(list_dispatch_valid_map),
    .list_dispatch_count(list_dispatch_count),
    .list_dispatch_core_map(list_dispatch_core_map),
    .list_dispatch_ctx(list_dispatch_ctx),
    .list_dispatch_bank(list_dispatch_bank),
    .dispatch_mem_req(dispatch_mem_req),
    .dispatch_mem_addr(dispatch_mem_addr),
    .mem_dispatch_grant(mem_dispatch_grant),
    .mem_dispatch_attempt(mem_rdata.attempt),
    .mem_dispatch_pinned(mem_rdata.pinned),
    .mem_dispatch_entry(mem_rdata.entry),
    .mem_dispatch_code_log(mem_rdata.code_log),
    .mem_dispatch_rm(mem_rdata.rm),
    .sched_rrec_valid(sched_rrec_valid),
    .rrec_sched_ready(rrec_sched_ready),
    .sched_rrec_job(sched_rrec_job),
    .rrec_sched_done(rrec_sched_done),
    .sched_fset_load_valid(sched_fset_load_valid),
    .fset_sched_load_ready(fset_sched_load_ready),
    .sched_fset_load_core(sched_fset_load_core),
    .sched_fset_load_key(sched_fset_load_key),
    .sched_fset_load_entry(sched_fset_load_entry),
    .sched_fset_load_pinned(sched_fset_load_pinned),
    .fset_sched_load_done(fset_sched_load_done),
    .sched_core_start_valid(sched_core_start_valid),
    .core_sched_start_ready(core_sched_start_ready),
    .sched_core_job(sched_core_job),
    .sched_core_pending(sched_core_pending),
    .sched_regs_decode(sched_regs_decode),
    .dispatch_top_done_valid(dispatch_top_done_valid),
    .dispatch_top_done_carrier(dispatch_top_done_carrier),
    .dispatch_top_done_bank(dispatch_top_done_bank)
  );

  tk_sched_release u_release (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .now(now_q),
    .list_release_probe_valid(list_release_probe_valid),
    .list_release_probe_start(list_release_probe_start),
    .list_release_probe_end(list_release_probe_end),
    .list_release_take_valid(list_release_take_valid),
    .list_release_take_carrier(list_release_take_carrier),
    .list_release_take_start(list_release_take_start),
    .list_release_take_end(list_release_take_end),
    .list_release_take_first_end(list_release_take_first_end),
    .list_release_take_count(list_release_take_count),
    .list_release_cut(list_release_cut),
    .release_list_window_hit(release_list_window_hit),
    .release_list_busy(release_list_busy),
    .reject_release_due(reject_release_due),
    .release_reject_handover(release_reject_handover),
    .release_mem_req(release_mem_req),
    .release_mem_addr(release_mem_addr),
    .mem_release_grant(mem_release_grant),
    .mem_release_attempt(mem_rdata.attempt),
    .sched_out_release_valid(sched_out_release_valid),
    .out_sched_release_ready(out_sched_release_ready),
    .sched_out_release_carrier(sched_out_release_carrier),
    .sched_out_release_attempt(sched_out_release_attempt),
    .sched_out_release_fields(sched_out_release_fields),
    .sched_out_release_last(sched_out_release_last),
    .sched_out_release_reject(sched_out_release_reject),
    .sched_out_release_list_reject(sched_out_release_list_reject),
    .sched_out_release_cycle(sched_out_release_cycle),
    .out_sched_list_done_valid(out_sched_list_done_valid),
    .out_sched_list_done_carrier(out_sched_list_done_carrier)
  );

  // Signals only the bound checker reads
  logic unused_check;

  assign unused_check = ^{core_sched_busy, plan_check_valid, plan_check_carrier,
                          plan_check_attempt, plan_check_start, plan_check_core,
                          mem_rdata.spare};

endmodule : tk_sched
