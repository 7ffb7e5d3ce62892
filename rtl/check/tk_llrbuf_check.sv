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
    input logic [QUARTER_ADDR_W-1:0] write_addr_s1,
    input logic                      trigger_valid_s1,
    input logic [     CARRIER_W-1:0] trigger_carrier_s1,
    input logic                      trigger_bank_s1,
    input logic [               1:0] llrbuf_sched_trigger_window_base,
    input logic [               2:0] llrbuf_sched_trigger_window_count,
    input logic                      llrbuf_sched_region_valid,
    input logic [     CARRIER_W-1:0] llrbuf_sched_region_carrier,
    input logic [         BANKS-1:0][QUARTERS*QUARTER_CCES-1:0] llrbuf_sched_complete,
    input logic [      CARRIERS-1:0] llrbuf_regs_region_open,
    input tk_carrier_cfg_t [CARRIERS-1:0] regs_all_cfg,
    input tk_own_e [      CARRIERS-1:0][BANKS-1:0] own_q,
    input logic [      CARRIERS-1:0][QUARTERS-1:0] window_quarters_q,
    input logic [      CARRIERS-1:0][BANKS-1:0][QUARTERS-1:0] bank_quarters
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
    trigger_valid_s1 |-> llrbuf_regs_write_bank[trigger_carrier_s1] != trigger_bank_s1);

  a_trigger_window_fits :
  assert property (@(posedge clk) disable iff (!checking_q)
    llrbuf_sched_trigger_valid
    |-> 3'(llrbuf_sched_trigger_window_base) + llrbuf_sched_trigger_window_count
        <= 3'(QUARTERS));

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

  // Windows
  // Two carriers never hold the same quarter, either as the window that beats are checked
  // against or as the quarters of banks in WRITE or SEARCH with the same bank index.
  logic [BANKS-1:0][QUARTERS-1:0] held_quarters;
  logic windows_apart;
  logic banks_apart;

  always_comb begin
    windows_apart = 1'b1;
    banks_apart = 1'b1;
    held_quarters = '0;
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      for (int other = carrier + 1; other < CARRIERS; other++) begin
        if ((window_quarters_q[carrier] & window_quarters_q[other]) != '0) begin
          windows_apart = 1'b0;
        end
        for (int bank = 0; bank < BANKS; bank++) begin
          if (own_q[carrier][bank] != OWN_FREE && own_q[other][bank] != OWN_FREE
              && (bank_quarters[carrier][bank] & bank_quarters[other][bank]) != '0) begin
            banks_apart = 1'b0;
          end
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (own_q[carrier][bank] != OWN_FREE) begin
          held_quarters[bank] = held_quarters[bank] | bank_quarters[carrier][bank];
        end
      end
    end
  end

  a_windows_apart :
  assert property (@(posedge clk) disable iff (!checking_q) windows_apart);

  a_banks_apart :
  assert property (@(posedge clk) disable iff (!checking_q) banks_apart);

  a_write_in_bank_window :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    write_valid_s1 |-> bank_quarters[write_carrier_s1][write_bank_s1][write_quarter_s1]);

  // Complete flags only in quarters of banks in WRITE or SEARCH
  logic flags_held;

  always_comb begin
    flags_held = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int quarter = 0; quarter < QUARTERS; quarter++) begin
        if (llrbuf_sched_complete[bank][quarter*QUARTER_CCES+:QUARTER_CCES] != '0
            && !held_quarters[bank][quarter]) begin
          flags_held = 1'b0;
        end
      end
    end
  end

  a_flags_held :
  assert property (@(posedge clk) disable iff (!checking_q) flags_held);

  // Region hold
  // A region whose carrier was disabled while it was open may end without the hold.
  logic [CARRIERS-1:0] carrier_enable;
  logic [CARRIERS-1:0] region_cut_q;

  always_comb begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      carrier_enable[carrier] = regs_all_cfg[carrier].enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_cut_q <= '0;
    end else if (flush) begin
      region_cut_q <= '0;
    end else begin
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        if (llrbuf_sched_region_valid && llrbuf_sched_region_carrier == CARRIER_W'(carrier)) begin
          region_cut_q[carrier] <= 1'b0;
        end else if (llrbuf_regs_region_open[carrier] && !carrier_enable[carrier]) begin
          region_cut_q[carrier] <= 1'b1;
        end
      end
    end
  end

  a_region_opens :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    llrbuf_sched_region_valid
    |-> llrbuf_regs_region_open[llrbuf_sched_region_carrier]);

  a_region_stays_open :
  assert property (@(posedge clk) disable iff (!checking_q || flush)
    llrbuf_sched_region_valid && !flush
    |=> llrbuf_regs_region_open[$past(llrbuf_sched_region_carrier)]);

  for (genvar carrier = 0; carrier < CARRIERS; carrier++) begin : g_region
    a_region_held :
    assert property (@(posedge clk) disable iff (!checking_q || flush)
      llrbuf_regs_region_open[carrier] && carrier_enable[carrier] && !flush
      && !(llrbuf_sched_trigger_valid && llrbuf_sched_trigger_carrier == CARRIER_W'(carrier))
      |=> llrbuf_regs_region_open[carrier]);

    a_trigger_in_region :
    assert property (@(posedge clk) disable iff (!checking_q || flush)
      llrbuf_sched_trigger_valid && llrbuf_sched_trigger_carrier == CARRIER_W'(carrier)
      && !region_cut_q[carrier]
      |-> llrbuf_regs_region_open[carrier]);
  end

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
    .write_addr_s1(write_addr_s1),
    .trigger_valid_s1(trigger_valid_s1),
    .trigger_carrier_s1(trigger_carrier_s1),
    .trigger_bank_s1(trigger_bank_s1),
    .llrbuf_sched_trigger_window_base(llrbuf_sched_trigger_window_base),
    .llrbuf_sched_trigger_window_count(llrbuf_sched_trigger_window_count),
    .llrbuf_sched_region_valid(llrbuf_sched_region_valid),
    .llrbuf_sched_region_carrier(llrbuf_sched_region_carrier),
    .llrbuf_sched_complete(llrbuf_sched_complete),
    .llrbuf_regs_region_open(llrbuf_regs_region_open),
    .regs_all_cfg(regs_all_cfg),
    .own_q(own_q),
    .window_quarters_q(window_quarters_q),
    .bank_quarters(bank_quarters)
);
