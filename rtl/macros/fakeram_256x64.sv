// fakeram_256x64 simulation model

module fakeram_256x64 (
  input  logic         clk,
  output logic [63:0] rd_out,
  input  logic         we_in,
  input  logic         ce_in,
  input  logic [7:0]   addr_in,
  input  logic [63:0] wd_in
);

  tk_fakeram_model #(
    .WIDTH (64),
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

endmodule : fakeram_256x64
