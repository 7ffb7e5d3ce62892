// Turku-SCL register block checks

module tk_regs_check
  import tk_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        s_axil_awvalid,
  input logic        s_axil_awready,
  input logic [15:0] s_axil_awaddr,
  input logic        s_axil_wvalid,
  input logic        s_axil_wready,
  input logic [31:0] s_axil_wdata,
  input logic [ 3:0] s_axil_wstrb,
  input logic        s_axil_bvalid,
  input logic        s_axil_bready,
  input logic [ 1:0] s_axil_bresp,
  input logic        s_axil_arvalid,
  input logic        s_axil_arready,
  input logic [15:0] s_axil_araddr,
  input logic        s_axil_rvalid,
  input logic        s_axil_rready,
  input logic [31:0] s_axil_rdata,
  input logic [ 1:0] s_axil_rresp,
  input logic        regs_all_hold,
  input logic        regs_core_gate_test,
  input logic        regs_all_flush,
  input logic        out_regs_idle,
  input logic        write_do,
  input logic        write_refused,
  input logic [CARRIERS-1:0] write_carrier,
  input logic [CARRIERS-1:0] commit_pending,
  input logic [CARRIERS-1:0] commit_due,
  input logic [CARRIERS-1:0] swap,
  input logic [CARRIERS-1:0] sched_regs_expanding,
  input logic [CARRIERS-1:0] llrbuf_regs_region_open,
  input logic [CARRIERS-1:0] llrbuf_regs_write_bank,
  input logic                sched_regs_slot_start,
  input logic [CARRIERS-1:0] shadow_enable,
  input logic [CARRIERS-1:0][1:0] shadow_window_base,
  input logic [CARRIERS-1:0][2:0] shadow_window_count,
  input tk_carrier_cfg_t [CARRIERS-1:0] regs_all_cfg
);

  // Gate the checks with a flopped reset to keep rst_n out of synchronous logic
  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  // Skip the first clock edge of the run
  // A register drawn at random before a reset that was already low sees no
  // reset edge and only takes its reset value at the first clock edge.
  bit clock_seen = 1'b0;

  always_ff @(posedge clk) begin
    clock_seen <= 1'b1;
  end

  // Count requests and responses
  logic [1:0] aw_owed;
  logic [1:0] w_owed;
  logic [1:0] ar_owed;
  logic aw_accept;
  logic w_accept;
  logic b_accept;
  logic ar_accept;
  logic r_accept;

  assign aw_accept = s_axil_awvalid && s_axil_awready;
  assign w_accept = s_axil_wvalid && s_axil_wready;
  assign b_accept = s_axil_bvalid && s_axil_bready;
  assign ar_accept = s_axil_arvalid && s_axil_arready;
  assign r_accept = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_owed <= '0;
      w_owed <= '0;
      ar_owed <= '0;
    end else begin
      aw_owed <= aw_owed + 2'(aw_accept) - 2'(b_accept);
      w_owed <= w_owed + 2'(w_accept) - 2'(b_accept);
      ar_owed <= ar_owed + 2'(ar_accept) - 2'(r_accept);
    end
  end

  // Reset state
  reset_quiet_a :
  assert property (@(posedge clk) !checks_on && clock_seen |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // Requests held until accepted
  aw_held_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));
  w_held_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(s_axil_wdata) && $stable(s_axil_wstrb));
  ar_held_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));
  full_strobe_a :
  assert property (@(posedge clk) disable iff (!checks_on) s_axil_wvalid |-> s_axil_wstrb == 4'hF);

  // Responses held until accepted
  b_held_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  r_held_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));

  // One response per request, one request at a time
  b_owed_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      s_axil_bvalid |-> aw_owed != '0 && w_owed != '0);
  r_owed_a :
  assert property (@(posedge clk) disable iff (!checks_on) s_axil_rvalid |-> ar_owed != '0);
  one_write_a :
  assert property (@(posedge clk) disable iff (!checks_on) aw_owed <= 2'd1 && w_owed <= 2'd1);
  one_read_a :
  assert property (@(posedge clk) disable iff (!checks_on) ar_owed <= 2'd1);
  legal_bresp_a :
  assert property (@(posedge clk) disable iff (!checks_on) s_axil_bvalid |-> !s_axil_bresp[0]);
  legal_rresp_a :
  assert property (@(posedge clk) disable iff (!checks_on) s_axil_rvalid |-> !s_axil_rresp[0]);

  // Settings writes refused while a commit waits or on a shared quarter
  refused_slverr_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      write_do && write_refused |=> s_axil_bresp == 2'b10);

  // Follow region starts and ends
  logic [CARRIERS-1:0] region_open_q;
  logic [CARRIERS-1:0] write_bank_q;
  logic flush_q;
  logic [CARRIERS-1:0] region_new_slot;
  logic [CARRIERS-1:0] region_ended;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_open_q <= '0;
      write_bank_q <= '0;
      flush_q <= 1'b0;
    end else begin
      region_open_q <= llrbuf_regs_region_open;
      write_bank_q <= llrbuf_regs_write_bank;
      flush_q <= regs_all_flush;
    end
  end

  assign region_new_slot = llrbuf_regs_region_open & ~region_open_q &
      {CARRIERS{sched_regs_slot_start}};
  assign region_ended = flush_q ? '0 : llrbuf_regs_write_bank ^ write_bank_q;

  // Held swaps and committed shadows
  // An open region holds only a swap that keeps the carrier enabled, and after its llr_tlast
  // beat also one that disables it.
  for (genvar c = 0; c < CARRIERS; c++) begin : g_carrier
    swap_not_held_a :
    assert property (@(posedge clk) disable iff (!checks_on)
        swap[c] |-> !sched_regs_expanding[c] && (!llrbuf_regs_region_open[c] ||
        region_new_slot[c] || (!shadow_enable[c] && !region_ended[c])));
    swap_disables_a :
    assert property (@(posedge clk) disable iff (!checks_on)
        commit_due[c] && !shadow_enable[c] && !sched_regs_expanding[c] && !region_ended[c]
        |-> swap[c]);
    commit_kept_a :
    assert property (@(posedge clk) disable iff (!checks_on)
        commit_pending[c] && !swap[c] |=> commit_pending[c]);
    shadow_frozen_a :
    assert property (@(posedge clk) disable iff (!checks_on)
        write_carrier[c] |-> !commit_pending[c]);
  end

  // Enabled windows of different carriers share no quarter, in either copy
  function automatic logic [3:0] window_quarters(input logic enable, input logic [1:0] base,
                                                 input logic [2:0] count);
    logic [3:0] quarters;
    for (int q = 0; q < 4; q++) begin
      quarters[q] = enable && 3'(q) >= {1'b0, base} && 3'(q) < {1'b0, base} + count;
    end
    return quarters;
  endfunction

  logic windows_apart;

  always_comb begin
    logic [CARRIERS-1:0][3:0] held;
    for (int c = 0; c < CARRIERS; c++) begin
      held[c] = window_quarters(shadow_enable[c], shadow_window_base[c], shadow_window_count[c]) |
          window_quarters(regs_all_cfg[c].enable, regs_all_cfg[c].window_base,
                          regs_all_cfg[c].window_count);
    end
    windows_apart = 1'b1;
    for (int c = 0; c < CARRIERS; c++) begin
      for (int other = c + 1; other < CARRIERS; other++) begin
        if ((held[c] & held[other]) != '0) windows_apart = 1'b0;
      end
    end
  end

  windows_apart_a :
  assert property (@(posedge clk) disable iff (!checks_on) windows_apart);

  // Keep the word and the GATES_OPEN bit of the write in flight
  logic [15:2] write_word_q;
  logic write_gates_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_word_q <= '0;
      write_gates_open_q <= 1'b0;
    end else begin
      if (aw_accept) write_word_q <= s_axil_awaddr[15:2];
      if (w_accept) write_gates_open_q <= s_axil_wdata[8];
    end
  end

  // CTRL.GATES_OPEN takes each accepted CTRL write and holds over a soft reset
  gate_test_reset_a :
  assert property (@(posedge clk) !checks_on && clock_seen |-> !regs_core_gate_test);
  gate_test_written_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      $rose(s_axil_bvalid) && s_axil_bresp == 2'b00 && write_word_q == 14'h0001 |->
      regs_core_gate_test == write_gates_open_q);
  gate_test_kept_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      !write_do |=> $stable(regs_core_gate_test));

  // Soft-reset sequence
  flush_when_idle_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      regs_all_flush |-> regs_all_hold && out_regs_idle);
  flush_ends_hold_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      regs_all_flush |=> !regs_all_flush && !regs_all_hold);

endmodule

bind tk_regs tk_regs_check u_regs_check (
  .clk           (clk),
  .rst_n         (rst_n),
  .s_axil_awvalid(s_axil_awvalid),
  .s_axil_awready(s_axil_awready),
  .s_axil_awaddr (s_axil_awaddr),
  .s_axil_wvalid (s_axil_wvalid),
  .s_axil_wready (s_axil_wready),
  .s_axil_wdata  (s_axil_wdata),
  .s_axil_wstrb  (s_axil_wstrb),
  .s_axil_bvalid (s_axil_bvalid),
  .s_axil_bready (s_axil_bready),
  .s_axil_bresp  (s_axil_bresp),
  .s_axil_arvalid(s_axil_arvalid),
  .s_axil_arready(s_axil_arready),
  .s_axil_araddr (s_axil_araddr),
  .s_axil_rvalid (s_axil_rvalid),
  .s_axil_rready (s_axil_rready),
  .s_axil_rdata  (s_axil_rdata),
  .s_axil_rresp  (s_axil_rresp),
  .regs_all_hold (regs_all_hold),
  .regs_core_gate_test(regs_core_gate_test),
  .regs_all_flush(regs_all_flush),
  .out_regs_idle (out_regs_idle),
  .write_do      (write_do),
  .write_refused (write_committed || write_overlap),
  .write_carrier (write_carrier),
  .commit_pending(commit_pending),
  .commit_due    (commit_due),
  .swap          (swap),
  .sched_regs_expanding(sched_regs_expanding),
  .llrbuf_regs_region_open(llrbuf_regs_region_open),
  .llrbuf_regs_write_bank(llrbuf_regs_write_bank),
  .sched_regs_slot_start(sched_regs_slot_start),
  .shadow_enable (shadow_enable),
  .shadow_window_base(shadow_window_base),
  .shadow_window_count(shadow_window_count),
  .regs_all_cfg  (regs_all_cfg)
);
