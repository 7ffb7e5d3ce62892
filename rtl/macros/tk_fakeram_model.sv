// Single-port macro behaviour

module tk_fakeram_model #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned WORDS = 256,
  parameter int unsigned ADDR_W = 8
) (
  input  logic              clk,
  output logic [WIDTH-1:0]  rd_out,
  input  logic              we_in,
  input  logic              ce_in,
  input  logic [ADDR_W-1:0] addr_in,
  input  logic [WIDTH-1:0]  wd_in
);

  logic [WIDTH-1:0] mem [WORDS];

  // Access one word per edge
  // An unknown control or an address past the last word spoils the memory or the read
  // data, as the macro would, and read data is defined only in the cycle after a read.
  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0 && ce_in !== 1'b1) begin
      rd_out <= 'x;
      for (int i = 0; i < WORDS; i++) mem[i] <= 'x;
    end else if (ce_in) begin
      if (we_in === 1'b1) begin
        if (!$isunknown(addr_in) && int'(addr_in) < WORDS) mem[addr_in] <= wd_in;
        else for (int i = 0; i < WORDS; i++) mem[i] <= 'x;
        rd_out <= 'x;
      end else if (we_in === 1'b0) begin
        if (!$isunknown(addr_in) && int'(addr_in) < WORDS) rd_out <= mem[addr_in];
        else rd_out <= 'x;
      end else begin
        rd_out <= 'x;
        for (int i = 0; i < WORDS; i++) mem[i] <= 'x;
      end
    end else begin
      rd_out <= 'x;
    end
  end

endmodule : tk_fakeram_model
