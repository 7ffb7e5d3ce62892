// tk_rst_sync: reset synchronizer, active low. The reset asserts at once
// (asynchronously) and deasserts two rising edges of clk after rst_ni rises.
module tk_rst_sync (
  input  logic clk,
  input  logic rst_ni,  // asynchronous reset in, active low
  output logic rst_no   // reset for the clk domain, active low
);
  logic [1:0] sync_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) sync_q <= 2'b00;
    else         sync_q <= {sync_q[0], 1'b1};
  end

  assign rst_no = sync_q[1];
endmodule : tk_rst_sync
