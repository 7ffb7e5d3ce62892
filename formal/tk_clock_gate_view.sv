// Clock gate, formal view

module tk_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic clk_gated
);

  logic unused;

  // Pass the clock. The enable rules are asserted on the gated flops instead.
  assign unused = enable ^ test_enable;
  assign clk_gated = clk;

endmodule : tk_clock_gate
