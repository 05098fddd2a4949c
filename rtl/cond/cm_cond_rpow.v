// Residual power of a set in noise units, and its share per live antenna for the report.
module cm_cond_rpow #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    clear,
    in_valid,
    in_read,
    in_sres,
    in_live,
    out_valid,
    out_pres,
    out_pa
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_cond.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NA = ANTENNAS;
  localparam integer N_W = $clog2(ANTENNAS + 1);
  localparam integer PARTS = CM_COND_PARTS;
  localparam integer PART_W = (CM_COND_W2_W + PARTS - 1) / PARTS;
  localparam integer SRES_W = CM_COND_W2_W + $clog2(12 * NA);
  localparam integer SP_W = PART_W + $clog2(12 * NA);  // part of Sres
  localparam integer PP_W = SP_W + 12;  // part of Sres times 2731
  localparam integer PROD_W = SRES_W + 12;
  localparam integer VAL_W = PROD_W - 23;  // P_res before its mantissa is cut
  localparam integer PRES_W = CM_COND_PRES_W;
  localparam integer RECIP_W = 47;  // ceil(2^46 / N), 2^46 for N = 1
  localparam integer PIPE = 4;
  localparam [11:0] THIRD_OF_1024 = 12'd2731;  // 2731 2^-23 for 1/3072

  input wire clk;
  input wire rst_n;
  input wire clear;

  input wire in_valid;
  input wire in_read;  // a residual record was read for the set
  input wire [PARTS*SP_W-1:0] in_sres;  // Sres, Q.16, part p weighs 2^(p PART_W)
  input wire [NA-1:0] in_live;

  output wire out_valid;
  output wire [PRES_W-1:0] out_pres;  // UQ.8, exponent above the mantissa
  output wire [31:0] out_pa;  // UQ16.16

  genvar g;
  integer i;

  // RECIPROCAL TABLE
  // Long division at elaboration, so no divider is built.
  function automatic [RECIP_W-1:0] recip_ceil(input integer count);
    reg [RECIP_W:0] rest;
    reg [RECIP_W:0] divisor;
    reg [RECIP_W-1:0] quotient;
    integer b;
    begin
      divisor = {{(RECIP_W - 31) {1'b0}}, count[31:0]};
      rest = 0;
      quotient = 0;
      for (b = RECIP_W - 1; b >= 0; b = b - 1) begin
        rest = {rest[RECIP_W-1:0], (b == 46) ? 1'b1 : 1'b0};
        if (rest >= divisor) begin
          rest = rest - divisor;
          quotient[b] = 1'b1;
        end
      end
      recip_ceil = (rest != 0) ? quotient + 1'b1 : quotient;
    end
  endfunction

  localparam integer SPAN = 1 << N_W;

  wire [RECIP_W-1:0] recip_table[0:SPAN-1];

  generate
    for (g = 0; g < SPAN; g = g + 1) begin : g_recip
      if ((g == 0) || (g > NA)) begin : g_zero
        assign recip_table[g] = {RECIP_W{1'b0}};
      end else begin : g_entry
        assign recip_table[g] = recip_ceil(g);
      end
    end
  endgenerate

  // VALID AND STAGE 1: SCALED SUM AND LIVE COUNT
  reg [PIPE-1:0] pipe_v_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_v_q <= {PIPE{1'b0}};
    end else if (clear) begin
      pipe_v_q <= {PIPE{1'b0}};
    end else begin
      pipe_v_q <= {pipe_v_q[PIPE-2:0], in_valid};
    end
  end

  function automatic [N_W-1:0] popcount(input [NA-1:0] mask);
    integer b;
    begin
      popcount = {N_W{1'b0}};
      for (b = 0; b < NA; b = b + 1) begin
        popcount = popcount + {{(N_W - 1) {1'b0}}, mask[b]};
      end
    end
  endfunction

  // The lowest product carries the rounding half of P_res, at bit 22
  reg [PARTS*PP_W-1:0] prod1_q;
  reg [N_W-1:0] count1_q;
  reg read1_q;

  generate
    for (g = 0; g < PARTS; g = g + 1) begin : g_prod
      wire [PP_W-1:0] rounding = (g == 0) ? {{(PP_W - 23) {1'b0}}, 1'b1, 22'd0} : {PP_W{1'b0}};

      always @(posedge clk) begin
        prod1_q[g*PP_W+:PP_W] <= in_sres[g*SP_W+:SP_W] * THIRD_OF_1024 + rounding;
      end
    end
  endgenerate

  always @(posedge clk) begin
    count1_q <= popcount(in_live);
    read1_q  <= in_read;
  end

  // STAGE 2: P_RES AND RECIPROCAL
  // From 2^30 up P_res has a nonzero exponent and pa saturates for every live count, so the
  // quotient takes the low 32 bits only.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD_W-1:0] prod_round;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    prod_round = {PROD_W{1'b0}};
    for (i = 0; i < PARTS; i = i + 1) begin
      prod_round = prod_round + ({{(PROD_W - PP_W) {1'b0}}, prod1_q[i*PP_W+:PP_W]} << (i * PART_W));
    end
  end

  wire [VAL_W-1:0] pres_value = prod_round[PROD_W-1:23];

  reg [VAL_W-1:0] value2_q;
  reg [31:0] pres2_q;
  reg big2_q;
  reg [RECIP_W-1:0] recip2_q;
  reg keep2_q;

  always @(posedge clk) begin
    value2_q <= pres_value;
    pres2_q  <= pres_value[31:0];
    big2_q   <= pres_value[VAL_W-1:30] != {(VAL_W - 30) {1'b0}};
    recip2_q <= recip_table[count1_q];
    keep2_q  <= read1_q && (count1_q != {N_W{1'b0}});
  end

  // STAGE 3: MANTISSA, AND PARTIAL PRODUCTS OF 256 P_RES / N_LIVE
  wire [CM_COND_FL_MAN_W-1:0] pres_man;
  wire [CM_COND_FL_EXP_W-1:0] pres_exp;

  cm_cond_fl #(
      .IN_W (VAL_W),
      .MAN_W(CM_COND_FL_MAN_W),
      .EXP_W(CM_COND_FL_EXP_W)
  ) u_pres (
      .in_value(value2_q),
      .out_man (pres_man),
      .out_exp (pres_exp)
  );

  reg [PRES_W-1:0] pres3_q;
  reg [47:0] part_lo3_q;
  reg [47:0] part_mid3_q;
  reg [46:0] part_hi3_q;
  reg big3_q;
  reg keep3_q;

  always @(posedge clk) begin
    pres3_q     <= {pres_exp, pres_man};
    part_lo3_q  <= pres2_q * recip2_q[15:0];
    part_mid3_q <= pres2_q * recip2_q[31:16];
    part_hi3_q  <= pres2_q * recip2_q[46:32];
    big3_q      <= big2_q;
    keep3_q     <= keep2_q;
  end

  // STAGE 4: QUOTIENT, SATURATED
  // The quotient keeps the factor 256 as a shift of 38 instead of 46.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [80:0] quotient_full = {33'd0, part_lo3_q} + {17'd0, part_mid3_q, 16'd0} + {2'd0, part_hi3_q, 32'd0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire pa_over = big3_q || (quotient_full[80:70] != 11'd0);

  reg [PRES_W-1:0] pres4_q;
  reg [31:0] pa4_q;

  always @(posedge clk) begin
    pres4_q <= pres3_q;
    pa4_q   <= !keep3_q ? 32'd0 : pa_over ? 32'hFFFF_FFFF : quotient_full[69:38];
  end

  assign out_valid = pipe_v_q[PIPE-1];
  assign out_pres  = pres4_q;
  assign out_pa    = pa4_q;

endmodule
