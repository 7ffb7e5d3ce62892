// Soft-bit buffer checker

module tk_llrbuf_check
  import tk_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      flush,
    input logic                      llr_tvalid,
    input logic                      llr_tready,
    input logic [        BEAT_W-1:0] llr_tdata,
    input logic [       TUSER_W-1:0] llr_tuser,
    input logic                      llr_tlast,
    input logic                      regs_all_hold,
    input logic                      llrbuf_sched_trigger_valid,
    input logic [     CARRIER_W-1:0] llrbuf_sched_trigger_carrier,
    input logic                      llrbuf_sched_trigger_bank,
    input logic                      sched_llrbuf_done_valid,
    input logic [     CARRIER_W-1:0] sched_llrbuf_done_carrier,
    input logic                      sched_llrbuf_done_bank,
    input logic [      CARRIERS-1:0] llrbuf_regs_overrun,
    input logic [      CARRIERS-1:0][1:0] llrbuf_regs_input_error,
    input logic [      CARRIERS-1:0] llrbuf_regs_write_bank,
    input logic                      rrec_llrbuf_rd_valid,
    input logic                      rrec_llrbuf_rd_bank,
    input logic [               1:0] rrec_llrbuf_rd_quarter,
    input logic [QUARTER_ADDR_W-1:0] rrec_llrbuf_rd_addr,
    input logic                      write_valid_s1,
    input logic                      write_bank_s1,
    input logic [               1:0] write_quarter_s1,
    input logic [QUARTER_ADDR_W-1:0] write_addr_s1
);

  // Start checking the cycle after reset ends
  logic checking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // Follow the carrier of each written beat
  logic [CARRIER_W-1:0] write_carrier_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_carrier_s1 <= '0;
    end else if (llr_tvalid && llr_tready) begin
      write_carrier_s1 <= llr_tuser[TUSER_W-1-:CARRIER_W];
    end
  end

  // Shadow banks in SEARCH from trigger to list-done
  logic [CARRIERS-1:0][BANKS-1:0] searched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searched_q <= '0;
    end else if (flush) begin
      searched_q <= '0;
    end else begin
      if (sched_llrbuf_done_valid) begin
        searched_q[sched_llrbuf_done_carrier][sched_llrbuf_done_bank] <= 1'b0;
      end
      if (llrbuf_sched_trigger_valid) begin
        searched_q[llrbuf_sched_trigger_carrier][llrbuf_sched_trigger_bank] <= 1'b1;
      end
    end
  end

  // Stream handshake
  a_ready_follows_hold :
  assert property (@(posedge clk) disable iff (!checking_q) llr_tready == !regs_all_hold);

  a_tvalid_known :
  assert property (@(posedge clk) disable iff (!checking_q) !$isunknown(llr_tvalid));

  a_beat_known :
  assert property (@(posedge clk) disable iff (!checking_q) llr_tvalid |-> !$isunknown(
      {llr_tdata, llr_tuser, llr_tlast}
  ));

  a_beat_held :
  assert property (@(posedge clk) disable iff (!checking_q)
    llr_tvalid && !llr_tready |=> llr_tvalid && $stable(
      {llr_tdata, llr_tuser, llr_tlast}
  ));

  // Ownership
  a_search_not_written :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    write_valid_s1 |-> !searched_q[write_carrier_s1][write_bank_s1]);

  a_trigger_on_free_bank :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    llrbuf_sched_trigger_valid
    |-> !searched_q[llrbuf_sched_trigger_carrier][llrbuf_sched_trigger_bank]);

  a_trigger_flips_bank :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    llrbuf_sched_trigger_valid
    |-> llrbuf_regs_write_bank[llrbuf_sched_trigger_carrier] != llrbuf_sched_trigger_bank);

  a_done_on_searched_bank :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    sched_llrbuf_done_valid |-> searched_q[sched_llrbuf_done_carrier][sched_llrbuf_done_bank]);

  a_overrun_one_carrier :
  assert property (@(posedge clk) disable iff (!checking_q) $onehot0(llrbuf_regs_overrun));

  // Input errors: a cut CCE and one bad beat at most
  logic [3:0] input_error_total;

  always_comb begin
    input_error_total = '0;
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      input_error_total = input_error_total + 4'(llrbuf_regs_input_error[carrier]);
    end
  end

  a_input_error_bound :
  assert property (@(posedge clk) disable iff (!checking_q) input_error_total <= 4'd2);

  // Macro access
  a_no_macro_clash :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    write_valid_s1 && rrec_llrbuf_rd_valid
    |-> {write_bank_s1, write_quarter_s1} != {rrec_llrbuf_rd_bank, rrec_llrbuf_rd_quarter});

  a_write_addr_range :
  assert property (@(posedge clk) disable iff (!checking_q)
    write_valid_s1 |-> write_addr_s1 < QUARTER_ADDR_W'(QUARTER_WORDS));

  a_read_addr_range :
  assert property (@(posedge clk) disable iff (!checking_q)
    rrec_llrbuf_rd_valid |-> rrec_llrbuf_rd_addr < QUARTER_ADDR_W'(QUARTER_WORDS));

endmodule : tk_llrbuf_check

bind tk_llrbuf tk_llrbuf_check u_llrbuf_check (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .llr_tvalid(llr_tvalid),
    .llr_tready(llr_tready),
    .llr_tdata(llr_tdata),
    .llr_tuser(llr_tuser),
    .llr_tlast(llr_tlast),
    .regs_all_hold(regs_all_hold),
    .llrbuf_sched_trigger_valid(llrbuf_sched_trigger_valid),
    .llrbuf_sched_trigger_carrier(llrbuf_sched_trigger_carrier),
    .llrbuf_sched_trigger_bank(llrbuf_sched_trigger_bank),
    .sched_llrbuf_done_valid(sched_llrbuf_done_valid),
    .sched_llrbuf_done_carrier(sched_llrbuf_done_carrier),
    .sched_llrbuf_done_bank(sched_llrbuf_done_bank),
    .llrbuf_regs_overrun(llrbuf_regs_overrun),
    .llrbuf_regs_input_error(llrbuf_regs_input_error),
    .llrbuf_regs_write_bank(llrbuf_regs_write_bank),
    .rrec_llrbuf_rd_valid(rrec_llrbuf_rd_valid),
    .rrec_llrbuf_rd_bank(rrec_llrbuf_rd_bank),
    .rrec_llrbuf_rd_quarter(rrec_llrbuf_rd_quarter),
    .rrec_llrbuf_rd_addr(rrec_llrbuf_rd_addr),
    .write_valid_s1(write_valid_s1),
    .write_bank_s1(write_bank_s1),
    .write_quarter_s1(write_quarter_s1),
    .write_addr_s1(write_addr_s1)
);
