// tk_ram_1r1w: flip-flop array with one write and one read port, read
// latency 1. A read of the word written in the same cycle returns the old
// word. At most 4,096 bits: larger arrays belong in a macro (tk_ram_sp).
module tk_ram_1r1w #(
  parameter  int unsigned WIDTH = 32,
  parameter  int unsigned DEPTH = 64,
  localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  input  logic             we,
  input  logic [AW-1:0]    waddr,
  input  logic [WIDTH-1:0] wdata,
  input  logic             re,
  input  logic [AW-1:0]    raddr,
  output logic [WIDTH-1:0] rdata
);
  if (WIDTH == 0 || DEPTH == 0 || longint'(WIDTH) * longint'(DEPTH) > 4096) begin : g_bad
    $fatal(1, "tk_ram_1r1w: WIDTH %0d x DEPTH %0d is not 1 to 4096 bits", WIDTH, DEPTH);
  end else begin : g_flops
    logic [WIDTH-1:0] mem [DEPTH];
    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
    end
    always_ff @(posedge clk) begin
      if (re) rdata <= mem[raddr];
    end
  end
endmodule : tk_ram_1r1w
