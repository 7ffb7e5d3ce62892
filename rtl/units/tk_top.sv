// Turku-SCL top level

module tk_top
  import tk_pkg::*;
(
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
  input  logic [31:0]                 tb_count
);

  localparam int CORES = 2;

  logic                               rst_sync_n;
  logic                               regs_all_flush;
  logic [CORES-1:0]                   sched_core_start_valid;
  logic [CORES-1:0]                   core_sched_start_ready;
  tk_core_job_t [CORES-1:0]           sched_core_job;
  logic [CORES-1:0]                   core_sched_busy;
  logic [CORES-1:0]                   sched_core_pending;
  logic                               regs_core_gate_test;
  logic [CORES-1:0]                   rrec_core_wr_valid;
  logic [4:0]                         rrec_core_wr_row;
  logic [LANES-1:0][LLR_W-1:0]        rrec_core_wr_data;
  logic [CORES-1:0]                   fset_core_wr_valid;
  logic [SET_ADDR_W-1:0]              fset_core_wr_addr;
  logic [63:0]                        fset_core_wr_data;
  logic [CORES-1:0]                   core_out_done_valid;
  tk_core_result_t [CORES-1:0]        core_out_result;

  // Shared units
  tk_subsys u_subsys (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .llr_tvalid             (llr_tvalid),
    .llr_tready             (llr_tready),
    .llr_tdata              (llr_tdata),
    .llr_tuser              (llr_tuser),
    .llr_tlast              (llr_tlast),
    .s_axil_awvalid         (s_axil_awvalid),
    .s_axil_awready         (s_axil_awready),
    .s_axil_awaddr          (s_axil_awaddr),
    .s_axil_awprot          (s_axil_awprot),
    .s_axil_wvalid          (s_axil_wvalid),
    .s_axil_wready          (s_axil_wready),
    .s_axil_wdata           (s_axil_wdata),
    .s_axil_wstrb           (s_axil_wstrb),
    .s_axil_bvalid          (s_axil_bvalid),
    .s_axil_bready          (s_axil_bready),
    .s_axil_bresp           (s_axil_bresp),
    .s_axil_arvalid         (s_axil_arvalid),
    .s_axil_arready         (s_axil_arready),
    .s_axil_araddr          (s_axil_araddr),
    .s_axil_arprot          (s_axil_arprot),
    .s_axil_rvalid          (s_axil_rvalid),
    .s_axil_rready          (s_axil_rready),
    .s_axil_rdata           (s_axil_rdata),
    .s_axil_rresp           (s_axil_rresp),
    .res_tvalid             (res_tvalid),
    .res_tready             (res_tready),
    .res_tdata              (res_tdata),
    .res_tlast              (res_tlast),
    .irq                    (irq),
    .tb_strobe              (tb_strobe),
    .tb_count               (tb_count),
    .rst_sync_n             (rst_sync_n),
    .regs_all_flush         (regs_all_flush),
    .sched_core_start_valid (sched_core_start_valid),
    .core_sched_start_ready (core_sched_start_ready),
    .sched_core_job         (sched_core_job),
    .core_sched_busy        (core_sched_busy),
    .sched_core_pending     (sched_core_pending),
    .regs_core_gate_test    (regs_core_gate_test),
    .rrec_core_wr_valid     (rrec_core_wr_valid),
    .rrec_core_wr_row       (rrec_core_wr_row),
    .rrec_core_wr_data      (rrec_core_wr_data),
    .fset_core_wr_valid     (fset_core_wr_valid),
    .fset_core_wr_addr      (fset_core_wr_addr),
    .fset_core_wr_data      (fset_core_wr_data),
    .core_out_done_valid    (core_out_done_valid),
    .core_out_result        (core_out_result)
  );

  // Decoder cores
  for (genvar core = 0; core < CORES; core++) begin : g_core
    tk_core u_core (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .flush                  (regs_all_flush),
      .sched_core_start_valid (sched_core_start_valid[core]),
      .core_sched_start_ready (core_sched_start_ready[core]),
      .sched_core_job         (sched_core_job[core]),
      .rrec_core_wr_valid     (rrec_core_wr_valid[core]),
      .rrec_core_wr_row       (rrec_core_wr_row),
      .rrec_core_wr_data      (rrec_core_wr_data),
      .fset_core_wr_valid     (fset_core_wr_valid[core]),
      .fset_core_wr_addr      (fset_core_wr_addr),
      .fset_core_wr_data      (fset_core_wr_data),
      .core_out_done_valid    (core_out_done_valid[core]),
      .core_out_result        (core_out_result[core]),
      .core_sched_busy        (core_sched_busy[core]),
      .sched_core_pending     (sched_core_pending[core]),
      .regs_core_gate_test    (regs_core_gate_test)
    );
  end

endmodule
