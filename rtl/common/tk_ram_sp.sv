// tk_ram_sp: single-port RAM, one access per cycle, read latency 1.
//
// Arrays of up to FlopMaxBits (4,096) bits are built from flip-flops. Larger
// arrays map to one ASAP7 fakeram macro whose word width equals WIDTH and
// whose depth is at least DEPTH:
//   WIDTH  DEPTH     macro
//     64   <= 256    fakeram_256x64
//    128   <= 256    fakeram_256x128
//    256   <= 256    fakeram7_256x256
// Any other size over 4,096 bits stops elaboration with $fatal; add the macro
// (and its model under rtl/macros) to support it.
//
// Access contract, the same for both implementations:
//   en & we   write wdata to word addr.
//   en & !we  read word addr; rdata holds it in the next cycle.
//   rdata is defined only in the cycle after a read: the macro gives unknown
//   read data after a write or an idle cycle, so the user captures it then.
//   An address of DEPTH or more is not allowed.
module tk_ram_sp #(
  parameter  int unsigned WIDTH = 32,
  parameter  int unsigned DEPTH = 64,
  localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  input  logic             en,
  input  logic             we,
  input  logic [AW-1:0]    addr,
  input  logic [WIDTH-1:0] wdata,
  output logic [WIDTH-1:0] rdata
);
  localparam longint unsigned Bits        = longint'(WIDTH) * longint'(DEPTH);
  localparam longint unsigned FlopMaxBits = 4096;
  localparam int unsigned     MacroAw     = 8;  // all supported macros have 256 words

  if (WIDTH == 0 || DEPTH == 0) begin : g_bad
    $fatal(1, "tk_ram_sp: WIDTH (%0d) and DEPTH (%0d) must be positive", WIDTH, DEPTH);
  end else if (Bits <= FlopMaxBits) begin : g_flops
    logic [WIDTH-1:0] mem [DEPTH];
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) mem[addr] <= wdata;
        else    rdata     <= mem[addr];
      end
    end
  end else if (DEPTH <= 256 && (WIDTH == 64 || WIDTH == 128 || WIDTH == 256)) begin : g_macro
    logic [MacroAw-1:0] maddr;
    if (AW < MacroAw) begin : g_pad
      assign maddr = {{(MacroAw - AW){1'b0}}, addr};
    end else begin : g_nopad
      assign maddr = addr;
    end
    if (WIDTH == 64) begin : g_256x64
      fakeram_256x64 u_mem (
        .clk(clk), .rd_out(rdata), .we_in(we), .ce_in(en), .addr_in(maddr), .wd_in(wdata));
    end else if (WIDTH == 128) begin : g_256x128
      fakeram_256x128 u_mem (
        .clk(clk), .rd_out(rdata), .we_in(we), .ce_in(en), .addr_in(maddr), .wd_in(wdata));
    end else begin : g_256x256
      fakeram7_256x256 u_mem (
        .clk(clk), .rd_out(rdata), .we_in(we), .ce_in(en), .addr_in(maddr), .wd_in(wdata));
    end
  end else begin : g_nomacro
    $fatal(1, "tk_ram_sp: no macro for WIDTH %0d x DEPTH %0d (%0d bits > 4096)",
           WIDTH, DEPTH, Bits);
  end
endmodule : tk_ram_sp
