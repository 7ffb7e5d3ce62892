// Turku-SCL shared units

module tk_subsys
  import tk_pkg::*;
#(
  localparam int CORES = 2
) (
  input  logic                        clk,
  input  logic                        rst_n,

  // LLR stream
  input  logic                        llr_tvalid,
  output logic                        llr_tready,
  input  logic [BEAT_W-1:0]           llr_tdata,
  input  logic [TUSER_W-1:0]          llr_tuser,
  input  logic                        llr_tlast,

  // Control
  input  logic                        s_axil_awvalid,
  output logic                        s_axil_awready,
  input  logic [15:0]                 s_axil_awaddr,
  input  logic [2:0]                  s_axil_awprot,
  input  logic                        s_axil_wvalid,
  output logic                        s_axil_wready,
  input  logic [31:0]                 s_axil_wdata,
  input  logic [3:0]                  s_axil_wstrb,
  output logic                        s_axil_bvalid,
  input  logic                        s_axil_bready,
  output logic [1:0]                  s_axil_bresp,
  input  logic                        s_axil_arvalid,
  output logic                        s_axil_arready,
  input  logic [15:0]                 s_axil_araddr,
  input  logic [2:0]                  s_axil_arprot,
  output logic                        s_axil_rvalid,
  input  logic                        s_axil_rready,
  output logic [31:0]                 s_axil_rdata,
  output logic [1:0]                  s_axil_rresp,

  // Results
  output logic                        res_tvalid,
  input  logic                        res_tready,
  output logic [RECORD_W-1:0]         res_tdata,
  output logic                        res_tlast,
  output logic                        irq,

  // Timebase
  input  logic                        tb_strobe,
  input  logic [31:0]                 tb_count,

  // Reset and flush of the cores
  output logic                        rst_sync_n,
  output logic                        regs_all_flush,

  // Core starts
  output logic [CORES-1:0]            sched_core_start_valid,
  input  logic [CORES-1:0]            core_sched_start_ready,
  output tk_core_job_t [CORES-1:0]    sched_core_job,
  input  logic [CORES-1:0]            core_sched_busy,

  // Core clock gates
  output logic [CORES-1:0]            sched_core_pending,
  output logic                        regs_core_gate_test,

  // Channel-buffer and set-image writes
  output logic [CORES-1:0]            rrec_core_wr_valid,
  output logic [4:0]                  rrec_core_wr_row,
  output logic [LANES-1:0][LLR_W-1:0] rrec_core_wr_data,
  output logic [CORES-1:0]            fset_core_wr_valid,
  output logic [SET_ADDR_W-1:0]       fset_core_wr_addr,
  output logic [63:0]                 fset_core_wr_data,

  // Core outcomes
  input  logic [CORES-1:0]            core_out_done_valid,
  input  tk_core_result_t [CORES-1:0] core_out_result
);

  // Settings and soft reset
  tk_carrier_cfg_t [CARRIERS-1:0]     regs_all_cfg;
  logic                               regs_all_hold;
  logic                               out_regs_idle;
  logic [CARRIER_W-1:0]               sched_regs_cand_carrier;
  logic [CAND_W-1:0]                  sched_regs_cand_index;
  tk_cand_t                           regs_sched_cand;
  logic [CARRIERS-1:0][7:0]           regs_sched_attempt_count;
  logic [CARRIERS-1:0]                sched_regs_expanding;
  logic                               sched_regs_slot_start;
  logic [31:0]                        sched_regs_slot_count;
  logic [CYCLE_W-1:0]                 sched_regs_slot_cycle;
  logic                               sched_regs_slot_seen;
  logic [CYCLE_W-1:0]                 sched_all_now;
  logic [CARRIERS-1:0]                sched_regs_in_flight;
  logic [CARRIERS-1:0]                sched_regs_reject;
  logic [CORES-1:0]                   sched_regs_decode;

  // Soft-bit buffer
  logic                               llrbuf_sched_trigger_valid;
  logic [CARRIER_W-1:0]               llrbuf_sched_trigger_carrier;
  logic                               llrbuf_sched_trigger_bank;
  logic [1:0]                         llrbuf_sched_trigger_window_base;
  logic [2:0]                         llrbuf_sched_trigger_window_count;
  logic                               llrbuf_sched_region_valid;
  logic [CARRIER_W-1:0]               llrbuf_sched_region_carrier;
  logic [BANKS-1:0][QUARTERS*QUARTER_CCES-1:0] llrbuf_sched_complete;
  logic                               sched_llrbuf_done_valid;
  logic [CARRIER_W-1:0]               sched_llrbuf_done_carrier;
  logic                               sched_llrbuf_done_bank;
  logic [CARRIERS-1:0]                llrbuf_regs_overrun;
  logic [CARRIERS-1:0][1:0]           llrbuf_regs_input_error;
  logic [CARRIERS-1:0]                llrbuf_regs_write_bank;
  logic [CARRIERS-1:0]                llrbuf_regs_region_open;
  logic                               rrec_llrbuf_rd_valid;
  logic                               rrec_llrbuf_rd_bank;
  logic [1:0]                         rrec_llrbuf_rd_quarter;
  logic [QUARTER_ADDR_W-1:0]          rrec_llrbuf_rd_addr;
  logic [LANES-1:0][LLR_W-1:0]        llrbuf_rrec_rd_data;

  // Rate recovery
  logic                               sched_rrec_valid;
  logic                               rrec_sched_ready;
  tk_rrec_job_t                       sched_rrec_job;
  logic                               rrec_sched_done;

  // Frozen sets
  logic                               sched_fset_pred_valid;
  logic                               fset_sched_pred_ready;
  tk_set_key_t                        sched_fset_pred_key;
  logic                               fset_sched_pred_valid;
  logic [3:0]                         fset_sched_pred_code_log;
  tk_rm_e                             fset_sched_pred_rm;
  logic [LIST_LOGS-1:0][COST_W-1:0]   fset_sched_pred_cycles;
  logic [1:0]                         fset_sched_pred_entry;
  logic                               fset_sched_pred_pinned;
  logic                               sched_fset_unpin_valid;
  logic [1:0]                         sched_fset_unpin_entry;
  logic                               sched_fset_load_valid;
  logic                               fset_sched_load_ready;
  logic                               sched_fset_load_core;
  tk_set_key_t                        sched_fset_load_key;
  logic [1:0]                         sched_fset_load_entry;
  logic                               sched_fset_load_pinned;
  logic                               fset_sched_load_done;

  // Output
  logic                               sched_out_ctx_valid;
  logic [CARRIER_W-1:0]               sched_out_ctx_carrier;
  tk_list_ctx_t                       sched_out_ctx;
  logic                               sched_out_reject_valid;
  logic [CARRIER_W-1:0]               sched_out_reject_carrier;
  tk_reason_e                         sched_out_reject_reason;
  logic [31:0]                        sched_out_reject_timestamp;
  logic [1:0]                         sched_out_reject_list_log;
  logic                               sched_out_list_reject_valid;
  logic                               out_sched_list_reject_ready;
  logic [CARRIER_W-1:0]               sched_out_list_reject_carrier;
  tk_reason_e                         sched_out_list_reject_reason;
  logic [31:0]                        sched_out_list_reject_timestamp;
  logic [1:0]                         sched_out_list_reject_list_log;
  logic                               sched_out_release_valid;
  logic                               out_sched_release_ready;
  logic [CARRIER_W-1:0]               sched_out_release_carrier;
  logic [ATTEMPT_W-1:0]               sched_out_release_attempt;
  tk_attempt_t                        sched_out_release_fields;
  logic                               sched_out_release_last;
  logic                               sched_out_release_reject;
  logic                               sched_out_release_list_reject;
  logic [CYCLE_W-1:0]                 sched_out_release_cycle;
  logic                               out_sched_list_done_valid;
  logic [CARRIER_W-1:0]               out_sched_list_done_carrier;
  logic                               out_regs_record;
  logic                               out_regs_detect;
  logic                               out_regs_late;
  logic                               out_regs_list_done;

  // Reset synchronizer
  tk_rst_sync u_rst_sync (
    .clk    (clk),
    .rst_ni (rst_n),
    .rst_no (rst_sync_n)
  );

  // Registers
  tk_regs u_regs (
    .clk                     (clk),
    .rst_n                   (rst_sync_n),
    .s_axil_awvalid          (s_axil_awvalid),
    .s_axil_awready          (s_axil_awready),
    .s_axil_awaddr           (s_axil_awaddr),
    .s_axil_awprot           (s_axil_awprot),
    .s_axil_wvalid           (s_axil_wvalid),
    .s_axil_wready           (s_axil_wready),
    .s_axil_wdata            (s_axil_wdata),
    .s_axil_wstrb            (s_axil_wstrb),
    .s_axil_bvalid           (s_axil_bvalid),
    .s_axil_bready           (s_axil_bready),
    .s_axil_bresp            (s_axil_bresp),
    .s_axil_arvalid          (s_axil_arvalid),
    .s_axil_arready          (s_axil_arready),
    .s_axil_araddr           (s_axil_araddr),
    .s_axil_arprot           (s_axil_arprot),
    .s_axil_rvalid           (s_axil_rvalid),
    .s_axil_rready           (s_axil_rready),
    .s_axil_rdata            (s_axil_rdata),
    .s_axil_rresp            (s_axil_rresp),
    .irq                     (irq),
    .regs_all_cfg            (regs_all_cfg),
    .sched_regs_cand_carrier (sched_regs_cand_carrier),
    .sched_regs_cand_index   (sched_regs_cand_index),
    .regs_sched_cand         (regs_sched_cand),
    .regs_sched_attempt_count(regs_sched_attempt_count),
    .sched_regs_expanding    (sched_regs_expanding),
    .sched_regs_slot_start   (sched_regs_slot_start),
    .sched_regs_slot_count   (sched_regs_slot_count),
    .sched_regs_slot_cycle   (sched_regs_slot_cycle),
    .sched_regs_slot_seen    (sched_regs_slot_seen),
    .sched_all_now           (sched_all_now),
    .sched_regs_in_flight    (sched_regs_in_flight),
    .regs_all_hold           (regs_all_hold),
    .out_regs_idle           (out_regs_idle),
    .regs_all_flush          (regs_all_flush),
    .regs_core_gate_test     (regs_core_gate_test),
    .llrbuf_regs_overrun     (llrbuf_regs_overrun),
    .llrbuf_regs_input_error (llrbuf_regs_input_error),
    .llrbuf_regs_write_bank  (llrbuf_regs_write_bank),
    .llrbuf_regs_region_open (llrbuf_regs_region_open),
    .sched_regs_reject       (sched_regs_reject),
    .sched_regs_decode       (sched_regs_decode),
    .out_regs_record         (out_regs_record),
    .out_regs_detect         (out_regs_detect),
    .out_regs_late           (out_regs_late),
    .out_regs_list_done      (out_regs_list_done)
  );

  // Soft-bit buffer
  tk_llrbuf u_llrbuf (
    .clk                               (clk),
    .rst_n                             (rst_sync_n),
    .flush                             (regs_all_flush),
    .llr_tvalid                        (llr_tvalid),
    .llr_tready                        (llr_tready),
    .llr_tdata                         (llr_tdata),
    .llr_tuser                         (llr_tuser),
    .llr_tlast                         (llr_tlast),
    .regs_all_cfg                      (regs_all_cfg),
    .regs_all_hold                     (regs_all_hold),
    .llrbuf_sched_trigger_valid        (llrbuf_sched_trigger_valid),
    .llrbuf_sched_trigger_carrier      (llrbuf_sched_trigger_carrier),
    .llrbuf_sched_trigger_bank         (llrbuf_sched_trigger_bank),
    .llrbuf_sched_trigger_window_base  (llrbuf_sched_trigger_window_base),
    .llrbuf_sched_trigger_window_count (llrbuf_sched_trigger_window_count),
    .llrbuf_sched_region_valid         (llrbuf_sched_region_valid),
    .llrbuf_sched_region_carrier       (llrbuf_sched_region_carrier),
    .llrbuf_sched_complete             (llrbuf_sched_complete),
    .sched_llrbuf_done_valid           (sched_llrbuf_done_valid),
    .sched_llrbuf_done_carrier         (sched_llrbuf_done_carrier),
    .sched_llrbuf_done_bank            (sched_llrbuf_done_bank),
    .llrbuf_regs_overrun               (llrbuf_regs_overrun),
    .llrbuf_regs_input_error           (llrbuf_regs_input_error),
    .llrbuf_regs_write_bank            (llrbuf_regs_write_bank),
    .llrbuf_regs_region_open           (llrbuf_regs_region_open),
    .rrec_llrbuf_rd_valid              (rrec_llrbuf_rd_valid),
    .rrec_llrbuf_rd_bank               (rrec_llrbuf_rd_bank),
    .rrec_llrbuf_rd_quarter            (rrec_llrbuf_rd_quarter),
    .rrec_llrbuf_rd_addr               (rrec_llrbuf_rd_addr),
    .llrbuf_rrec_rd_data               (llrbuf_rrec_rd_data)
  );

  // Rate recovery
  tk_rrec u_rrec (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .flush                  (regs_all_flush),
    .sched_rrec_valid       (sched_rrec_valid),
    .rrec_sched_ready       (rrec_sched_ready),
    .sched_rrec_job         (sched_rrec_job),
    .rrec_llrbuf_rd_valid   (rrec_llrbuf_rd_valid),
    .rrec_llrbuf_rd_bank    (rrec_llrbuf_rd_bank),
    .rrec_llrbuf_rd_quarter (rrec_llrbuf_rd_quarter),
    .rrec_llrbuf_rd_addr    (rrec_llrbuf_rd_addr),
    .llrbuf_rrec_rd_data    (llrbuf_rrec_rd_data),
    .rrec_core_wr_valid     (rrec_core_wr_valid),
    .rrec_core_wr_row       (rrec_core_wr_row),
    .rrec_core_wr_data      (rrec_core_wr_data),
    .rrec_sched_done        (rrec_sched_done)
  );

  // Frozen sets
  tk_fset u_fset (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .flush                    (regs_all_flush),
    .sched_fset_pred_valid    (sched_fset_pred_valid),
    .fset_sched_pred_ready    (fset_sched_pred_ready),
    .sched_fset_pred_key      (sched_fset_pred_key),
    .fset_sched_pred_valid    (fset_sched_pred_valid),
    .fset_sched_pred_code_log (fset_sched_pred_code_log),
    .fset_sched_pred_rm       (fset_sched_pred_rm),
    .fset_sched_pred_cycles   (fset_sched_pred_cycles),
    .fset_sched_pred_entry    (fset_sched_pred_entry),
    .fset_sched_pred_pinned   (fset_sched_pred_pinned),
    .sched_fset_unpin_valid   (sched_fset_unpin_valid),
    .sched_fset_unpin_entry   (sched_fset_unpin_entry),
    .sched_fset_load_valid    (sched_fset_load_valid),
    .fset_sched_load_ready    (fset_sched_load_ready),
    .sched_fset_load_core     (sched_fset_load_core),
    .sched_fset_load_key      (sched_fset_load_key),
    .sched_fset_load_entry    (sched_fset_load_entry),
    .sched_fset_load_pinned   (sched_fset_load_pinned),
    .fset_core_wr_valid       (fset_core_wr_valid),
    .fset_core_wr_addr        (fset_core_wr_addr),
    .fset_core_wr_data        (fset_core_wr_data),
    .fset_sched_load_done     (fset_sched_load_done)
  );

  // Scheduler
  tk_sched u_sched (
    .clk                               (clk),
    .rst_n                             (rst_sync_n),
    .flush                             (regs_all_flush),
    .tb_strobe                         (tb_strobe),
    .tb_count                          (tb_count),
    .regs_all_cfg                      (regs_all_cfg),
    .sched_regs_cand_carrier           (sched_regs_cand_carrier),
    .sched_regs_cand_index             (sched_regs_cand_index),
    .regs_sched_cand                   (regs_sched_cand),
    .regs_sched_attempt_count          (regs_sched_attempt_count),
    .sched_regs_expanding              (sched_regs_expanding),
    .sched_regs_slot_start             (sched_regs_slot_start),
    .sched_regs_slot_count             (sched_regs_slot_count),
    .sched_regs_slot_cycle             (sched_regs_slot_cycle),
    .sched_regs_slot_seen              (sched_regs_slot_seen),
    .sched_all_now                     (sched_all_now),
    .sched_regs_in_flight              (sched_regs_in_flight),
    .sched_regs_reject                 (sched_regs_reject),
    .sched_regs_decode                 (sched_regs_decode),
    .llrbuf_sched_trigger_valid        (llrbuf_sched_trigger_valid),
    .llrbuf_sched_trigger_carrier      (llrbuf_sched_trigger_carrier),
    .llrbuf_sched_trigger_bank         (llrbuf_sched_trigger_bank),
    .llrbuf_sched_trigger_window_base  (llrbuf_sched_trigger_window_base),
    .llrbuf_sched_trigger_window_count (llrbuf_sched_trigger_window_count),
    .llrbuf_sched_region_valid         (llrbuf_sched_region_valid),
    .llrbuf_sched_region_carrier       (llrbuf_sched_region_carrier),
    .llrbuf_sched_complete             (llrbuf_sched_complete),
    .sched_llrbuf_done_valid           (sched_llrbuf_done_valid),
    .sched_llrbuf_done_carrier         (sched_llrbuf_done_carrier),
    .sched_llrbuf_done_bank            (sched_llrbuf_done_bank),
    .sched_fset_pred_valid             (sched_fset_pred_valid),
    .fset_sched_pred_ready             (fset_sched_pred_ready),
    .sched_fset_pred_key               (sched_fset_pred_key),
    .fset_sched_pred_valid             (fset_sched_pred_valid),
    .fset_sched_pred_code_log          (fset_sched_pred_code_log),
    .fset_sched_pred_rm                (fset_sched_pred_rm),
    .fset_sched_pred_cycles            (fset_sched_pred_cycles),
    .fset_sched_pred_entry             (fset_sched_pred_entry),
    .fset_sched_pred_pinned            (fset_sched_pred_pinned),
    .sched_fset_unpin_valid            (sched_fset_unpin_valid),
    .sched_fset_unpin_entry            (sched_fset_unpin_entry),
    .sched_fset_load_valid             (sched_fset_load_valid),
    .fset_sched_load_ready             (fset_sched_load_ready),
    .sched_fset_load_core              (sched_fset_load_core),
    .sched_fset_load_key               (sched_fset_load_key),
    .sched_fset_load_entry             (sched_fset_load_entry),
    .sched_fset_load_pinned            (sched_fset_load_pinned),
    .fset_sched_load_done              (fset_sched_load_done),
    .sched_rrec_valid                  (sched_rrec_valid),
    .rrec_sched_ready                  (rrec_sched_ready),
    .sched_rrec_job                    (sched_rrec_job),
    .rrec_sched_done                   (rrec_sched_done),
    .sched_core_start_valid            (sched_core_start_valid),
    .core_sched_start_ready            (core_sched_start_ready),
    .sched_core_job                    (sched_core_job),
    .core_sched_busy                   (core_sched_busy),
    .sched_core_pending                (sched_core_pending),
    .sched_out_ctx_valid               (sched_out_ctx_valid),
    .sched_out_ctx_carrier             (sched_out_ctx_carrier),
    .sched_out_ctx                     (sched_out_ctx),
    .sched_out_reject_valid            (sched_out_reject_valid),
    .sched_out_reject_carrier          (sched_out_reject_carrier),
    .sched_out_reject_reason           (sched_out_reject_reason),
    .sched_out_reject_timestamp        (sched_out_reject_timestamp),
    .sched_out_reject_list_log         (sched_out_reject_list_log),
    .sched_out_list_reject_valid       (sched_out_list_reject_valid),
    .out_sched_list_reject_ready       (out_sched_list_reject_ready),
    .sched_out_list_reject_carrier     (sched_out_list_reject_carrier),
    .sched_out_list_reject_reason      (sched_out_list_reject_reason),
    .sched_out_list_reject_timestamp   (sched_out_list_reject_timestamp),
    .sched_out_list_reject_list_log    (sched_out_list_reject_list_log),
    .sched_out_release_valid           (sched_out_release_valid),
    .out_sched_release_ready           (out_sched_release_ready),
    .sched_out_release_carrier         (sched_out_release_carrier),
    .sched_out_release_attempt         (sched_out_release_attempt),
    .sched_out_release_fields          (sched_out_release_fields),
    .sched_out_release_last            (sched_out_release_last),
    .sched_out_release_reject          (sched_out_release_reject),
    .sched_out_release_list_reject     (sched_out_release_list_reject),
    .sched_out_release_cycle           (sched_out_release_cycle),
    .out_sched_list_done_valid         (out_sched_list_done_valid),
    .out_sched_list_done_carrier       (out_sched_list_done_carrier)
  );

  // Output
  tk_out u_out (
    .clk                         (clk),
    .rst_n                       (rst_sync_n),
    .flush                       (regs_all_flush),
    .regs_all_hold               (regs_all_hold),
    .out_regs_idle               (out_regs_idle),
    .sched_all_now               (sched_all_now),
    .core_out_done_valid         (core_out_done_valid),
    .core_out_result             (core_out_result),
    .sched_out_ctx_valid         (sched_out_ctx_valid),
    .sched_out_ctx_carrier       (sched_out_ctx_carrier),
    .sched_out_ctx               (sched_out_ctx),
    .sched_out_reject_valid      (sched_out_reject_valid),
    .sched_out_reject_carrier    (sched_out_reject_carrier),
    .sched_out_reject_reason     (sched_out_reject_reason),
    .sched_out_reject_timestamp  (sched_out_reject_timestamp),
    .sched_out_reject_list_log   (sched_out_reject_list_log),
    .sched_out_list_reject_valid (sched_out_list_reject_valid),
    .out_sched_list_reject_ready (out_sched_list_reject_ready),
    .sched_out_list_reject_carrier(sched_out_list_reject_carrier),
    .sched_out_list_reject_reason(sched_out_list_reject_reason),
    .sched_out_list_reject_timestamp(sched_out_list_reject_timestamp),
    .sched_out_list_reject_list_log(sched_out_list_reject_list_log),
    .sched_out_release_valid     (sched_out_release_valid),
    .out_sched_release_ready     (out_sched_release_ready),
    .sched_out_release_carrier   (sched_out_release_carrier),
    .sched_out_release_attempt   (sched_out_release_attempt),
    .sched_out_release_fields    (sched_out_release_fields),
    .sched_out_release_last      (sched_out_release_last),
    .sched_out_release_reject    (sched_out_release_reject),
    .sched_out_release_list_reject(sched_out_release_list_reject),
    .sched_out_release_cycle     (sched_out_release_cycle),
    .out_sched_list_done_valid   (out_sched_list_done_valid),
    .out_sched_list_done_carrier (out_sched_list_done_carrier),
    .res_tvalid                  (res_tvalid),
    .res_tready                  (res_tready),
    .res_tdata                   (res_tdata),
    .res_tlast                   (res_tlast),
    .out_regs_record             (out_regs_record),
    .out_regs_detect             (out_regs_detect),
    .out_regs_late               (out_regs_late),
    .out_regs_list_done          (out_regs_list_done)
  );

endmodule
