// Turku-SCL register block checks

module tk_regs_check (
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
  input logic        regs_all_flush,
  input logic        out_regs_idle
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
  .regs_all_flush(regs_all_flush),
  .out_regs_idle (out_regs_idle)
);
