// Carrier settings checker

module tk_regs_settings_check
  import tk_pkg::*;
#(
    localparam int CARRIER_WORD_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic [CARRIERS-1:0] regs_settings_write,
    input logic write_cand,
    input logic [CARRIER_WORD_W-1:0] write_cand_index,
    input logic [CARRIERS-1:0][7:0] shadow_blind_count
);

  // Check the old candidate read of the blind count update. Its index is
  // wider than the table, so a write past the last candidate must leave the
  // count alone.
  for (genvar c = 0; c < CARRIERS; c++) begin : g_carrier
    a_cand_count_index :
    assert property (@(posedge clk) disable iff (!rst_n)
      (regs_settings_write[c] && write_cand && (write_cand_index >= CARRIER_WORD_W'(CAND_MAX))) |=>
        $stable(shadow_blind_count[c]));
  end

endmodule : tk_regs_settings_check

bind tk_regs_settings tk_regs_settings_check u_settings_check (
    .clk(clk),
    .rst_n(rst_n),
    .regs_settings_write(regs_settings_write),
    .write_cand(write_cand),
    .write_cand_index(write_cand_index),
    .shadow_blind_count(shadow_blind_count)
);
