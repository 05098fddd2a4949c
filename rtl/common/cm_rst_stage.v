// Reset stage of one laid-out block: cleared at once, released on the next clock edge.
module cm_rst_stage (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_n
);

  // The staged reset drives asynchronous resets downstream by design.
  /* verilator lint_off SYNCASYNCNET */
  reg stage_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      stage_q <= 1'b0;
    end else begin
      stage_q <= 1'b1;
    end
  end

  assign rst_n = stage_q;

endmodule
