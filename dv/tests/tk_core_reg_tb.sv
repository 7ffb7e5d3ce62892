// Decoder core between registers

module tk_core_reg_tb
  import tk_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic flush,
  input  logic sched_core_start_valid,
  output logic core_sched_start_ready,
  input  logic [$bits(tk_core_job_t)-1:0] sched_core_job,
  input  logic rrec_core_wr_valid,
  input  logic [4:0] rrec_core_wr_row,
  input  logic [127:0] rrec_core_wr_data,
  input  logic fset_core_wr_valid,
  input  logic [5:0] fset_core_wr_addr,
  input  logic [63:0] fset_core_wr_data,
  output logic core_out_done_valid,
  output logic [$bits(tk_core_result_t)-1:0] core_out_result,
  output logic core_sched_busy,
  input  logic sched_core_pending,
  input  logic regs_core_gate_test
);

  // Keep the registers out of the toplevel. dv/sim_verilator.sh makes every variable of the
  // toplevel writable through VPI, and Verilator evaluates all logic fed by such a variable,
  // outputs included, again at the start of every time step. That hides a block that reads
  // lookups left from its evaluation before.
  tk_core_reg_tb_body u_body (
    .clk, .rst_n, .flush, .sched_core_start_valid, .core_sched_start_ready, .sched_core_job,
    .rrec_core_wr_valid, .rrec_core_wr_row, .rrec_core_wr_data,
    .fset_core_wr_valid, .fset_core_wr_addr, .fset_core_wr_data,
    .core_out_done_valid, .core_out_result, .core_sched_busy,
    .sched_core_pending, .regs_core_gate_test
  );

endmodule

module tk_core_reg_tb_body
  import tk_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic flush,
  input  logic sched_core_start_valid,
  output logic core_sched_start_ready,
  input  logic [$bits(tk_core_job_t)-1:0] sched_core_job,
  input  logic rrec_core_wr_valid,
  input  logic [4:0] rrec_core_wr_row,
  input  logic [127:0] rrec_core_wr_data,
  input  logic fset_core_wr_valid,
  input  logic [5:0] fset_core_wr_addr,
  input  logic [63:0] fset_core_wr_data,
  output logic core_out_done_valid,
  output logic [$bits(tk_core_result_t)-1:0] core_out_result,
  output logic core_sched_busy,
  input  logic sched_core_pending,
  input  logic regs_core_gate_test
);

  logic core_rst_n;
  logic flush_q, start_valid_q, row_valid_q, word_valid_q, pending_q, gate_test_q;
  logic [$bits(tk_core_job_t)-1:0] job_q;
  logic [4:0] row_q;
  logic [127:0] row_data_q;
  logic [5:0] word_addr_q;
  logic [63:0] word_data_q;
  logic start_ready, done_valid, busy;
  logic [$bits(tk_core_result_t)-1:0] result;

  // Release the core's reset a cycle after rst_n
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) core_rst_n <= 1'b0;
    else core_rst_n <= 1'b1;
  end

  // Delay every input by one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q       <= 1'b0;
      start_valid_q <= 1'b0;
      job_q         <= '0;
      row_valid_q   <= 1'b0;
      row_q         <= '0;
      row_data_q    <= '0;
      word_valid_q  <= 1'b0;
      word_addr_q   <= '0;
      word_data_q   <= '0;
      pending_q     <= 1'b0;
      gate_test_q   <= 1'b0;
    end else begin
      flush_q       <= flush;
      start_valid_q <= sched_core_start_valid;
      job_q         <= sched_core_job;
      row_valid_q   <= rrec_core_wr_valid;
      row_q         <= rrec_core_wr_row;
      row_data_q    <= rrec_core_wr_data;
      word_valid_q  <= fset_core_wr_valid;
      word_addr_q   <= fset_core_wr_addr;
      word_data_q   <= fset_core_wr_data;
      pending_q     <= sched_core_pending;
      gate_test_q   <= regs_core_gate_test;
    end
  end

  // Delay every output by one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_sched_start_ready <= 1'b0;
      core_out_done_valid    <= 1'b0;
      core_out_result        <= '0;
      core_sched_busy        <= 1'b0;
    end else begin
      core_sched_start_ready <= start_ready;
      core_out_done_valid    <= done_valid;
      core_out_result        <= result;
      core_sched_busy        <= busy;
    end
  end

  tk_core u_core (
    .clk,
    .rst_n(core_rst_n),
    .flush(flush_q),
    .sched_core_start_valid(start_valid_q),
    .core_sched_start_ready(start_ready),
    .sched_core_job(job_q),
    .rrec_core_wr_valid(row_valid_q),
    .rrec_core_wr_row(row_q),
    .rrec_core_wr_data(row_data_q),
    .fset_core_wr_valid(word_valid_q),
    .fset_core_wr_addr(word_addr_q),
    .fset_core_wr_data(word_data_q),
    .core_out_done_valid(done_valid),
    .core_out_result(result),
    .core_sched_busy(busy),
    .sched_core_pending(pending_q),
    .regs_core_gate_test(gate_test_q)
  );

endmodule
