// fakeram7_256x256: behavioural simulation model of the ASAP7 fakeram macro of the
// same name (256 words x 256 bits, one port). Simulation only: synthesis
// takes the macro from its Liberty and LEF views. Pin names and order follow
// the macro's Liberty view.
//
// One access per rising clock edge while ce_in is high:
//   we_in = 1: wd_in is written to word addr_in; rd_out becomes unknown.
//   we_in = 0: word addr_in appears on rd_out after the edge (latency 1).
// With ce_in low rd_out becomes unknown, so read data is defined only in the
// cycle after a read. An unknown control or an address past the last word
// makes the memory, or the read data, unknown.
module fakeram7_256x256 (
  input  logic clk,
  output logic [255:0] rd_out,
  input  logic we_in,
  input  logic ce_in,
  input  logic [7:0] addr_in,
  input  logic [255:0] wd_in
);
  localparam int unsigned Words = 256;

  logic [255:0] mem [Words];

  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0 && ce_in !== 1'b1) begin
      rd_out <= 'x;
      for (int i = 0; i < Words; i++) mem[i] <= 'x;
    end else if (ce_in) begin
      if (we_in === 1'b1) begin
        if (!$isunknown(addr_in) && int'(addr_in) < Words) mem[addr_in] <= wd_in;
        else for (int i = 0; i < Words; i++) mem[i] <= 'x;
        rd_out <= 'x;
      end else if (we_in === 1'b0) begin
        if (!$isunknown(addr_in) && int'(addr_in) < Words) rd_out <= mem[addr_in];
        else rd_out <= 'x;
      end else begin
        rd_out <= 'x;
        for (int i = 0; i < Words; i++) mem[i] <= 'x;
      end
    end else begin
      rd_out <= 'x;
    end
  end
endmodule : fakeram7_256x256
