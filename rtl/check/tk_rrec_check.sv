// Rate-recovery checker

module tk_rrec_check
  import tk_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              flush,
    input logic                              sched_rrec_valid,
    input logic                              rrec_sched_ready,
    input tk_rrec_job_t                      sched_rrec_job,
    input logic                              rrec_llrbuf_rd_valid,
    input logic                              rrec_llrbuf_rd_bank,
    input logic         [               1:0] rrec_llrbuf_rd_quarter,
    input logic         [QUARTER_ADDR_W-1:0] rrec_llrbuf_rd_addr,
    input logic         [               1:0] rrec_core_wr_valid,
    input logic         [               4:0] rrec_core_wr_row,
    input logic                              rrec_sched_done
);

  localparam int unsigned LeftW = 12;

  // Start checking the cycle after reset ends
  logic checking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // Track the job in flight
  logic job_start;
  logic job_open_q;
  logic [LeftW-1:0] cycles_left_q;
  logic [LeftW-1:0] reads_left_q;
  logic [4:0] next_row_q;
  logic [4:0] last_row_q;
  logic job_core_q;
  logic job_bank_q;
  logic [LeftW-1:0] job_cycles;
  logic [LeftW-1:0] job_reads;
  logic [4:0] job_last_row;

  assign job_start = sched_rrec_valid && rrec_sched_ready;
  assign job_reads = LeftW'(CCE_WORDS) * LeftW'(al_cces(sched_rrec_job.al_code));
  assign job_last_row = 5'((1 << sched_rrec_job.code_log) / LANES - 1);
  assign job_cycles = job_reads + LeftW'(job_last_row) + 1'b1 + LeftW'(RREC_FILL_LATENCY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q <= 1'b0;
      cycles_left_q <= '0;
      reads_left_q <= '0;
      next_row_q <= '0;
      last_row_q <= '0;
      job_core_q <= 1'b0;
      job_bank_q <= 1'b0;
    end else if (flush) begin
      job_open_q   <= 1'b0;
      reads_left_q <= '0;
    end else begin
      if (job_open_q && cycles_left_q != '0) begin
        cycles_left_q <= cycles_left_q - 1'b1;
      end
      if (rrec_llrbuf_rd_valid && reads_left_q != '0) begin
        reads_left_q <= reads_left_q - 1'b1;
      end
      if (rrec_core_wr_valid != '0) begin
        next_row_q <= next_row_q + 1'b1;
      end
      if (rrec_sched_done) begin
        job_open_q <= 1'b0;
      end
      if (job_start) begin
        job_open_q <= 1'b1;
        cycles_left_q <= job_cycles - 1'b1;
        reads_left_q <= job_reads;
        next_row_q <= '0;
        last_row_q <= job_last_row;
        job_core_q <= sched_rrec_job.core;
        job_bank_q <= sched_rrec_job.bank;
      end
    end
  end

  // Request handshake
  a_valid_known :
  assert property (@(posedge clk) disable iff (!checking_q) !$isunknown(sched_rrec_valid));

  a_request_held :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    sched_rrec_valid && !rrec_sched_ready |=> sched_rrec_valid && $stable(
      sched_rrec_job
  ));

  a_one_job :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    job_start |-> !job_open_q || rrec_sched_done);

  // Request settings
  a_job_al :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    job_start |-> sched_rrec_job.al_code <= 3'd4);

  a_job_code_log :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    job_start |-> sched_rrec_job.code_log >= 4'(CODE_LOG_MIN)
               && sched_rrec_job.code_log <= 4'(CODE_LOG_MAX));

  a_job_e :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    job_start |-> sched_rrec_job.e == E_W'(CCE_LLRS) * E_W'(al_cces(
      sched_rrec_job.al_code
  )));

  a_job_rm :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    job_start |-> (sched_rrec_job.rm_mode == RM_REPEAT)
                  == (32'(sched_rrec_job.e) >= (32'd1 << sched_rrec_job.code_log)));

  // Done timing
  a_done_exact :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    rrec_sched_done == (job_open_q && cycles_left_q == '0));

  a_done_on_last_row :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    rrec_sched_done |-> rrec_core_wr_valid != '0 && rrec_core_wr_row == last_row_q);

  // Soft-bit reads
  a_reads_in_job :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    rrec_llrbuf_rd_valid |-> job_open_q && reads_left_q != '0
                              && rrec_llrbuf_rd_bank == job_bank_q
                              && !$isunknown(
      {rrec_llrbuf_rd_quarter, rrec_llrbuf_rd_addr}
  ));

  a_reads_complete :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    rrec_sched_done |-> reads_left_q == '0);

  // Channel-buffer writes
  a_write_one_core :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    rrec_core_wr_valid != '0 |-> rrec_core_wr_valid == (2'b01 << job_core_q));

  a_write_rows_in_order :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    rrec_core_wr_valid != '0 |-> job_open_q && rrec_core_wr_row == next_row_q
                                  && rrec_core_wr_row <= last_row_q);

endmodule : tk_rrec_check

bind tk_rrec tk_rrec_check u_rrec_check (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .sched_rrec_valid(sched_rrec_valid),
    .rrec_sched_ready(rrec_sched_ready),
    .sched_rrec_job(sched_rrec_job),
    .rrec_llrbuf_rd_valid(rrec_llrbuf_rd_valid),
    .rrec_llrbuf_rd_bank(rrec_llrbuf_rd_bank),
    .rrec_llrbuf_rd_quarter(rrec_llrbuf_rd_quarter),
    .rrec_llrbuf_rd_addr(rrec_llrbuf_rd_addr),
    .rrec_core_wr_valid(rrec_core_wr_valid),
    .rrec_core_wr_row(rrec_core_wr_row),
    .rrec_sched_done(rrec_sched_done)
);
