// ASAP7 integrated clock gate, coverage view

module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  logic unused;

  // Pass the clock, because every gated flop keeps its own enable
  assign unused = ENA ^ SE;
  assign GCLK   = CLK;

endmodule : ICGx1_ASAP7_75t_R
