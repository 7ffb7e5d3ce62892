// tk_rst_sync: reset synchronizer, active low. The reset asserts at once
// (asynchronously) and deasserts STAGES rising edges of clk after rst_ni rises.
module tk_rst_sync #(
  parameter int STAGES = 2
) (
  input  logic clk,
  input  logic rst_ni,  // asynchronous reset in, active low
  output logic rst_no   // reset for the clk domain, active low
);
  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q[0] <= 1'b1;
      for (int i = 1; i < STAGES; i++) sync_q[i] <= sync_q[i-1];
    end
  end

  assign rst_no = sync_q[STAGES-1];
endmodule : tk_rst_sync
