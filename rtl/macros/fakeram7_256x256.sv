// fakeram7_256x256 simulation model

module fakeram7_256x256 (
  input  logic         clk,
  output logic [255:0] rd_out,
  input  logic         we_in,
  input  logic         ce_in,
  input  logic [7:0]   addr_in,
  input  logic [255:0] wd_in
);

  tk_fakeram_model #(
    .WIDTH (256),
    .WORDS (256),
    .ADDR_W(8)
  ) u_model (
    .clk    (clk),
    .rd_out (rd_out),
    .we_in  (we_in),
    .ce_in  (ce_in),
    .addr_in(addr_in),
    .wd_in  (wd_in)
  );

endmodule : fakeram7_256x256
