// Exponent application and unbiasing of every layer with one round-half-up and saturation.
module cm_comb_scale #(
    parameter integer LAYERS = 16,
    parameter integer ACC_W  = 38
) (
    clk,
    enable,
    in_acc,
    in_gain,
    in_rsh,
    out_x
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_comb.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer P_W = ACC_W + CM_CB_GAIN_W - 1;
  localparam integer WIDE_W = P_W + 17;

  input wire clk;
  input wire enable;
  input wire [LAYERS*2*ACC_W-1:0] in_acc;
  input wire [LAYERS*CM_CB_GAIN_W-1:0] in_gain;  // unbias mantissa, or 32768 for one
  input wire [LAYERS*CM_CB_RSH_W-1:0] in_rsh;  // clip(16 - e, 0, 72)
  output wire [LAYERS*32-1:0] out_x;  // I at [32k +: 16], Q above it

  localparam signed [WIDE_W-1:0] Q_HI = 65534;
  localparam signed [WIDE_W-1:0] Q_LO = -65535;

  genvar k;
  genvar c;

  generate
    for (k = 0; k < LAYERS; k = k + 1) begin : g_layer
      wire signed [CM_CB_GAIN_W-1:0] gain = in_gain[CM_CB_GAIN_W*k+:CM_CB_GAIN_W];
      reg [CM_CB_RSH_W-1:0] rsh_s1;

      always @(posedge clk) begin
        if (enable) begin
          rsh_s1 <= in_rsh[CM_CB_RSH_W*k+:CM_CB_RSH_W];
        end
      end

      for (c = 0; c < 2; c = c + 1) begin : g_comp
        wire signed [ACC_W-1:0] acc = in_acc[2*ACC_W*k+ACC_W*c+:ACC_W];

        // stage 1: gain product
        reg signed  [  P_W-1:0] prod_s1;

        always @(posedge clk) begin
          if (enable) begin
            prod_s1 <= acc * gain;
          end
        end

        // stage 2: shift of P 2^17 and clip, one extra fraction bit kept
        reg signed [CM_CB_Q_W-1:0] half_s2;
        wire signed [WIDE_W-1:0] wide = {prod_s1, 17'd0};
        wire signed [WIDE_W-1:0] shifted = wide >>> rsh_s1;

        always @(posedge clk) begin
          if (enable) begin
            if (shifted > Q_HI) begin
              half_s2 <= Q_HI[CM_CB_Q_W-1:0];
            end else if (shifted < Q_LO) begin
              half_s2 <= Q_LO[CM_CB_Q_W-1:0];
            end else begin
              half_s2 <= shifted[CM_CB_Q_W-1:0];
            end
          end
        end

        // stage 3: round half up into Q4.11
        reg signed [15:0] x_s3;
        wire signed [CM_CB_Q_W-1:0] bumped = half_s2 + 18'sd1;

        always @(posedge clk) begin
          if (enable) begin
            x_s3 <= bumped[16:1];
          end
        end

        assign out_x[32*k+16*c+:16] = x_s3;

        // Bit 0 is the rounded-away half, and bit 17 is a sign copy after the clip.
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_bits = bumped[0] ^ bumped[CM_CB_Q_W-1];
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end
  endgenerate

endmodule
