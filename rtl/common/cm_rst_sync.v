// Reset synchronizer: asynchronous assertion, two-flop synchronized deassertion.
module cm_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  // The synchronized reset drives asynchronous resets downstream by design.
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[1];

endmodule
