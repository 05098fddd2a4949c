// Column norms of the first pass, accumulated in parts and cut to mantissa and exponent.
module cm_cond_norm #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    start,
    add,
    column,
    beat_sums,
    nq_flat
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_cond.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NL = LAYERS;
  localparam integer NA = ANTENNAS;
  localparam integer K_W = $clog2(4 * NL) - 2;
  localparam integer NQ_W = CM_COND_NQ_W;
  localparam integer W2_W = CM_COND_W2_W;
  localparam integer N_W = W2_W + $clog2(NA);  // column norm, Q.16
  localparam integer PARTS = CM_COND_PARTS;
  localparam integer PART_W = (W2_W + PARTS - 1) / PARTS;
  localparam integer BP_W = PART_W + $clog2(NA / 4);  // part of the norm of one beat
  localparam integer NP_W = PART_W + $clog2(NA);  // part of a column norm, NA terms
  localparam integer NJ_W = NP_W + 1;  // and the lowest part, which holds the rounding half

  input wire clk;
  input wire start;
  input wire add;
  input wire [K_W-1:0] column;
  input wire [PARTS*BP_W-1:0] beat_sums;
  output wire [NL*NQ_W-1:0] nq_flat;  // two cycles behind the last add

  genvar p;
  genvar g;
  integer i;

  // ACCUMULATORS
  // The lowest part starts at 128, the rounding half of the Q.8 norm, so the rounding needs
  // no add of its own.
  wire [NL*PARTS*NJ_W-1:0] norm_parts;  // column g, part p at (g PARTS + p) NJ_W

  generate
    for (p = 0; p < PARTS; p = p + 1) begin : g_norm
      localparam integer ACC_W = (p == 0) ? NJ_W : NP_W;
      wire [ACC_W-1:0] init = {{(ACC_W - 8) {1'b0}}, (p == 0) ? 8'd128 : 8'd0};
      reg [ACC_W-1:0] norm_q[0:NL-1];

      always @(posedge clk) begin
        if (start) begin
          for (i = 0; i < NL; i = i + 1) begin
            norm_q[i] <= init;
          end
        end else if (add) begin
          norm_q[column] <= norm_q[column] + {{(ACC_W - BP_W) {1'b0}}, beat_sums[p*BP_W+:BP_W]};
        end
      end

      for (g = 0; g < NL; g = g + 1) begin : g_col
        assign norm_parts[(g*PARTS+p)*NJ_W+:ACC_W] = norm_q[g];
        if (ACC_W < NJ_W) begin : g_pad
          assign norm_parts[(g*PARTS+p)*NJ_W+ACC_W] = 1'b0;
        end
      end
    end
  endgenerate

  // JOIN AND CUT
  // Two free-running stages, so the result lags the accumulators by two cycles.
  generate
    for (g = 0; g < NL; g = g + 1) begin : g_col
      /* verilator lint_off UNUSEDSIGNAL */
      reg [N_W:0] rounded;  // bits below 8 are rounded off
      /* verilator lint_on UNUSEDSIGNAL */

      always @(*) begin
        rounded = {(N_W + 1) {1'b0}};
        for (i = 0; i < PARTS; i = i + 1) begin
          rounded = rounded + ({{(N_W + 1 - NJ_W) {1'b0}}, norm_parts[(g*PARTS+i)*NJ_W+:NJ_W]} <<
              (i * PART_W));
        end
      end

      wire [CM_COND_FL_MAN_W-1:0] nq_man;
      wire [CM_COND_FL_EXP_W-1:0] nq_exp;
      reg [N_W-8:0] rounded_q;  // Q.8
      reg [NQ_W-1:0] nq_q;

      cm_cond_fl #(
          .IN_W (N_W - 7),
          .MAN_W(CM_COND_FL_MAN_W),
          .EXP_W(CM_COND_FL_EXP_W)
      ) u_nq (
          .in_value(rounded_q),
          .out_man (nq_man),
          .out_exp (nq_exp)
      );

      always @(posedge clk) begin
        rounded_q <= rounded[N_W:8];
        nq_q      <= {nq_exp, nq_man};
      end

      assign nq_flat[g*NQ_W+:NQ_W] = nq_q;
    end
  endgenerate

endmodule
