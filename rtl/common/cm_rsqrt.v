// Pipelined reciprocal square root: table seed and one Newton step, seven cycles from in_x to out_y.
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
  localparam [20:0] THREE = 21'd786432;  // 3 in UQ2.18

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

  reg  [MANT_W-1:0] s1_f;
  reg  [       5:0] s1_e;
  reg  [      24:0] s2_g;  // UQ2.23
  reg  [SEED_W-1:0] s2_y0;
  reg  [       5:0] s2_e;
  reg  [      24:0] s3_g;
  reg  [      18:0] s3_h;  // UQ2.18
  reg  [SEED_W-1:0] s3_y0;
  reg  [       5:0] s3_e;
  reg  [      20:0] s4_w;
  reg  [SEED_W-1:0] s4_y0;
  reg  [       5:0] s4_e;
  reg  [      20:0] s5_z;
  reg  [SEED_W-1:0] s5_y0;
  reg  [       5:0] s5_e;
  reg  [      38:0] s6_p;
  reg  [       5:0] s6_e;
  reg  [      17:0] s7_y;
  reg  [       5:0] s7_e;

  // Rounding drops the low bits of these sums.
  // verilator lint_off UNUSEDSIGNAL
  wire [      35:0] y0_square = s2_y0 * s2_y0;
  wire [      36:0] h_round = {1'b0, y0_square} + 37'd32768;
  wire [      43:0] gh = s3_g * s3_h;
  wire [      44:0] w_round = {1'b0, gh} + 45'd4194304;
  wire [      39:0] y1_round = {1'b0, s6_p} + 40'd262144;
  // verilator lint_on UNUSEDSIGNAL
  wire [      20:0] y1 = y1_round[39:19];

  always @(posedge clk) begin
    if (en) begin
      s1_f  <= norm_f;
      s1_e  <= norm_e;

      // SEED
      s2_g  <= s1_e[0] ? {s1_f, 1'b0} : {1'b0, s1_f};
      s2_y0 <= cm_rsqrt_seed({s1_e[0], s1_f[22:16]});
      s2_e  <= s1_e;

      // NEWTON STEP
      s3_g  <= s2_g;
      s3_h  <= h_round[34:16];
      s3_y0 <= s2_y0;
      s3_e  <= s2_e;

      s4_w  <= w_round[43:23];
      s4_y0 <= s3_y0;
      s4_e  <= s3_e;

      s5_z  <= THREE - s4_w;
      s5_y0 <= s4_y0;
      s5_e  <= s4_e;

      s6_p  <= s5_y0 * s5_z;
      s6_e  <= s5_e;

      s7_y  <= (y1 > {3'd0, ONE}) ? ONE : y1[17:0];
      s7_e  <= s6_e;
    end
  end

  assign out_y = s7_y;
  assign out_e = s7_e;

endmodule
