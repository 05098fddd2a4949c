// Unsigned value truncated to a mantissa and a power-of-two exponent.
module cm_cond_fl #(
    parameter integer IN_W  = 78,
    parameter integer MAN_W = 30,
    parameter integer EXP_W = 6
) (
    input  wire [ IN_W-1:0] in_value,
    output wire [MAN_W-1:0] out_man,
    output wire [EXP_W-1:0] out_exp    // bit length above MAN_W, zero below it
);

  integer b;

  reg [EXP_W-1:0] shift;

  always @(*) begin
    shift = {EXP_W{1'b0}};
    for (b = MAN_W; b < IN_W; b = b + 1) begin
      if (in_value[b]) shift = b[EXP_W-1:0] - MAN_W[EXP_W-1:0] + 1'b1;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [IN_W-1:0] shifted = in_value >> shift;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_man = shifted[MAN_W-1:0];
  assign out_exp = shift;

endmodule
