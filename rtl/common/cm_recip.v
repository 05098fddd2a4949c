// Pipelined reciprocal: table seed and one Newton step, six cycles from in_x to out_y.
module cm_recip #(
    parameter integer IN_W = 32
) (
    input  wire            clk,
    input  wire            en,
    input  wire [IN_W-1:0] in_x,   // x >= 1
    output wire [    17:0] out_y,  // 1/x ~ out_y 2^-(17 + out_e)
    output wire [     5:0] out_e
);

  localparam integer MANT_W = 24;
  localparam integer SEED_W = 18;
  localparam [31:0] TOP_BIT = IN_W - 1;
  localparam [17:0] ONE = 18'd131072;

  `include "cm_seed_tab.vh"

  function automatic [5:0] msb_index;
    input [IN_W-1:0] value;
    integer b;
    begin
      msb_index = 6'd0;
      for (b = 0; b < IN_W; b = b + 1) begin
        if (value[b]) msb_index = b[5:0];
      end
    end
  endfunction

  // NORMALIZE
  // Bits below the top 24 of a wide input are dropped by design.
  // verilator lint_off UNUSEDSIGNAL
  wire [       5:0] norm_e = msb_index(in_x);
  wire [  IN_W-1:0] norm_x = in_x << (TOP_BIT[5:0] - norm_e);
  // verilator lint_on UNUSEDSIGNAL
  wire [MANT_W-1:0] norm_f;

  generate
    if (IN_W >= MANT_W) begin : g_wide
      assign norm_f = norm_x[IN_W-1-:MANT_W];
    end else begin : g_narrow
      assign norm_f = {norm_x, {(MANT_W - IN_W) {1'b0}}};
    end
  endgenerate

  // The Newton step keeps the top 19 mantissa bits.
  // verilator lint_off UNUSEDSIGNAL
  reg [MANT_W-1:0] s1_f;
  // verilator lint_on UNUSEDSIGNAL
  reg [5:0] s1_e;
  reg [18:0] s2_f;  // UQ1.18
  reg [SEED_W-1:0] s2_y0;
  reg [5:0] s2_e;
  reg [36:0] s3_t;  // f y0, UQ2.35
  reg [SEED_W-1:0] s3_y0;
  reg [5:0] s3_e;
  reg [19:0] s4_u;  // 2 - f y0, UQ1.18
  reg [SEED_W-1:0] s4_y0;
  reg [5:0] s4_e;
  reg [37:0] s5_p;
  reg [5:0] s5_e;
  reg [17:0] s6_y;
  reg [5:0] s6_e;

  // Rounding drops the low bits of these sums.
  // verilator lint_off UNUSEDSIGNAL
  wire [37:0] two_minus_t = {2'b01, 36'd0} - {1'b0, s3_t} + {21'd0, 1'b1, 16'd0};
  wire [38:0] y1_round = {1'b0, s5_p} + 39'd131072;
  // verilator lint_on UNUSEDSIGNAL
  wire [20:0] y1 = y1_round[38:18];

  always @(posedge clk) begin
    if (en) begin
      s1_f  <= norm_f;
      s1_e  <= norm_e;

      // SEED
      s2_f  <= s1_f[23:5];
      s2_y0 <= cm_recip_seed(s1_f[22:15]);
      s2_e  <= s1_e;

      // NEWTON STEP, PRODUCTS REGISTERED BEFORE THEIR SUMS
      s3_t  <= s2_f * s2_y0;
      s3_y0 <= s2_y0;
      s3_e  <= s2_e;

      s4_u  <= two_minus_t[36:17];
      s4_y0 <= s3_y0;
      s4_e  <= s3_e;

      s5_p  <= s4_y0 * s4_u;
      s5_e  <= s4_e;

      s6_y  <= (y1 > {3'd0, ONE}) ? ONE : y1[17:0];
      s6_e  <= s5_e;
    end
  end

  assign out_y = s6_y;
  assign out_e = s6_e;

endmodule
