// Pipelined reciprocal square root: table seed and one Newton step, eight cycles from in_x to out_y.
module cm_rsqrt #(
    parameter integer IN_W = 32
) (
    input  wire            clk,
    input  wire            en,
    input  wire [IN_W-1:0] in_x,   // x >= 1
    output wire [    17:0] out_y,  // 1/sqrt(x) ~ out_y 2^-(17 + out_e / 2), halves rounded down
    output wire [     5:0] out_e
);

  localparam integer MANT_W = 24;
  localparam integer SEED_W = 18;
  localparam [31:0] TOP_BIT = IN_W - 1;
  localparam [17:0] ONE = 18'd131072;
  localparam [19:0] THREE = 20'd786432;  // 3 in UQ2.18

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
  reg [19:0] s2_g;  // UQ2.18
  reg [SEED_W-1:0] s2_y0;
  reg [5:0] s2_e;
  reg [19:0] s3_g;
  reg [35:0] s3_sq;  // y0^2, UQ2.34
  reg [SEED_W-1:0] s3_y0;
  reg [5:0] s3_e;
  reg [19:0] s4_g;
  reg [18:0] s4_h;  // UQ2.18
  reg [SEED_W-1:0] s4_y0;
  reg [5:0] s4_e;
  reg [38:0] s5_gh;
  reg [SEED_W-1:0] s5_y0;
  reg [5:0] s5_e;
  reg [19:0] s6_z;  // 3 - g y0^2, UQ2.18
  reg [SEED_W-1:0] s6_y0;
  reg [5:0] s6_e;
  reg [37:0] s7_p;
  reg [5:0] s7_e;
  reg [17:0] s8_y;
  reg [5:0] s8_e;

  // Rounding drops the low bits of these sums.
  // verilator lint_off UNUSEDSIGNAL
  wire [36:0] h_round = {1'b0, s3_sq} + 37'd32768;
  wire [39:0] w_round = {1'b0, s5_gh} + 40'd131072;
  wire [38:0] y1_round = {1'b0, s7_p} + 39'd262144;
  wire [21:0] w = w_round[39:18];  // below 2^20 for every seed
  // verilator lint_on UNUSEDSIGNAL
  wire [19:0] y1 = y1_round[38:19];

  always @(posedge clk) begin
    if (en) begin
      s1_f  <= norm_f;
      s1_e  <= norm_e;

      // SEED
      s2_g  <= s1_e[0] ? s1_f[23:4] : {1'b0, s1_f[23:5]};
      s2_y0 <= cm_rsqrt_seed({s1_e[0], s1_f[22:16]});
      s2_e  <= s1_e;

      // NEWTON STEP, PRODUCTS REGISTERED BEFORE THEIR SUMS
      s3_g  <= s2_g;
      s3_sq <= s2_y0 * s2_y0;
      s3_y0 <= s2_y0;
      s3_e  <= s2_e;

      s4_g  <= s3_g;
      s4_h  <= h_round[34:16];
      s4_y0 <= s3_y0;
      s4_e  <= s3_e;

      s5_gh <= s4_g * s4_h;
      s5_y0 <= s4_y0;
      s5_e  <= s4_e;

      s6_z  <= THREE - w[19:0];
      s6_y0 <= s5_y0;
      s6_e  <= s5_e;

      s7_p  <= s6_y0 * s6_z;
      s7_e  <= s6_e;

      s8_y  <= (y1 > {2'd0, ONE}) ? ONE : y1[17:0];
      s8_e  <= s7_e;
    end
  end

  assign out_y = s8_y;
  assign out_e = s8_e;

endmodule
