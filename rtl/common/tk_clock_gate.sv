// Clock gate

module tk_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic clk_gated
);

  // Integrated gate cell: low-phase latch on enable or test enable, then AND
  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(clk_gated)
  );

endmodule : tk_clock_gate
