// Gate proofs of the decoder core

module tk_gate_props
  import tk_pkg::*;
(
  input logic                                clk,
  input logic                                rst_n,
  input logic                                flush,
  input logic                                start_valid,
  input tk_core_job_t                        job,
  input logic                                pending,
  input logic                                rrec_core_wr_valid,
  input logic [4:0]                          rrec_core_wr_row,
  input logic [LANES-1:0][LLR_W-1:0]         rrec_core_wr_data,
  input logic                                fset_core_wr_valid,
  input logic [SET_ADDR_W-1:0]               fset_core_wr_addr,
  input logic [63:0]                         fset_core_wr_data
);

  logic start_ready;
  logic done_valid;
  tk_core_result_t result;
  logic busy;

  tk_core u_core (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .sched_core_start_valid(start_valid),
    .core_sched_start_ready(start_ready),
    .sched_core_job(job),
    .rrec_core_wr_valid(rrec_core_wr_valid),
    .rrec_core_wr_row(rrec_core_wr_row),
    .rrec_core_wr_data(rrec_core_wr_data),
    .fset_core_wr_valid(fset_core_wr_valid),
    .fset_core_wr_addr(fset_core_wr_addr),
    .fset_core_wr_data(fset_core_wr_data),
    .core_out_done_valid(done_valid),
    .core_out_result(result),
    .core_sched_busy(busy),
    .sched_core_pending(pending),
    .regs_core_gate_test(1'b0)
  );

`ifdef FORMAL

  localparam int ROWS = CODE_MAX / LANES;

  logic start;
  tk_set_header_t header;
  logic unused;

  assign start = start_valid && start_ready;
  assign header = tk_set_header_t'(fset_core_wr_data);
  assign unused = ^{result, busy};

  // Start from reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Drive the core as the subsystem does: jobs of 1, 2 or 4 paths, the code
  // length of the build, writes inside the buffers, a start only while its
  // attempt is pending, and no start or write in the core's retimed reset cycle
  always_comb begin
    assume (job.list_log <= 2'd2);
    assume (rrec_core_wr_row < 5'(ROWS));
    assume (fset_core_wr_addr < SET_ADDR_W'(SET_WORDS));
    if (fset_core_wr_valid && fset_core_wr_addr == SET_ADDR_W'(SET_WORD_HEADER)) begin
      assume (header.code_log == 4'(CODE_LOG_MAX));
    end
    if (start) assume (pending);
    if (!u_core.rst_core_n) assume (!start_valid && !rrec_core_wr_valid && !fset_core_wr_valid);
  end

  // Note the job's list size at the start handshake
  logic [LIST_MAX-1:0] used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (flush) begin
      used_q <= '0;
    end else if (start) begin
      for (int l = 0; l < LIST_MAX; l++) used_q[l] <= l < (1 << job.list_log);
    end
  end

  // Check that a slot at or above L is never live or a parent
  tk_select_t select;
  logic [LIST_MAX-1:0] live;

  assign select = u_core.sort_core_select;
  assign live = u_core.sort_crc_live;

  always_comb begin
    if (rst_n) begin
      assert (u_core.core_path_used == used_q);
      for (int l = 0; l < LIST_MAX; l++) begin
        if (!used_q[l]) begin
          assert (!live[l]);
          if (select.valid) assert (!select.live[l]);
          for (int m = 0; m < LIST_MAX; m++) begin
            if (select.valid && m != l) assert (select.parent[m] != LIST_W'(l));
          end
        end
      end
    end
  end

  // Record a select at L = 1, 2 and 4
  logic [2:0] select_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_seen_q <= '0;
    end else begin
      for (int k = 0; k < 3; k++) begin
        if (select.valid && used_q == LIST_MAX'((1 << (1 << k)) - 1)) select_seen_q[k] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (start);
      cover (select_seen_q[0]);
      cover (select_seen_q[1]);
      cover (select_seen_q[2]);
      cover (done_valid);
    end
  end

`endif

endmodule : tk_gate_props
