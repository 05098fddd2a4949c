// Expected power of a PRB-symbol: the selected layer norms plus the noise term.
module cm_cond_epow #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    adv,
    in_norms,
    in_pres,
    in_count,
    out_epow
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_cond.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NL = LAYERS;
  localparam integer VAL_W = CM_COND_FL_VAL_W;
  localparam integer TREE = $clog2(NL);
  localparam integer ALIGN = 4 - TREE;  // sums reach stage 6 with the live count
  localparam integer SUM_W = VAL_W + TREE + 1;  // expected power before its mantissa is cut
  localparam integer LIVE_W = ($clog2(ANTENNAS + 1) > 5) ? $clog2(ANTENNAS + 1) : 5;
  localparam integer SMALL_W = LIVE_W + 8;  // 256 N_live is below 2^SMALL_W
  localparam integer PARTS = CM_COND_PARTS;
  localparam integer PART_W = (VAL_W + PARTS - 1) / PARTS;
  localparam integer TREE_W = PART_W + TREE;  // part of the norm sum
  localparam integer PSUM_W = TREE_W + 1;  // part of the expected power

  input wire clk;
  input wire adv;
  input wire [NL*VAL_W-1:0] in_norms;  // stage 2, zero for a layer not selected
  input wire [VAL_W-1:0] in_pres;  // stage 2
  input wire [LIVE_W-1:0] in_count;  // stage 5
  output wire [CM_POW_W-1:0] out_epow;  // stage 8

  genvar p;
  integer i;

  // NORM SUMS
  wire [PARTS*TREE_W-1:0] tree_sums;
  wire [PARTS*TREE_W-1:0] norm_sum;

  cm_cond_psum #(
      .COUNT(NL),
      .IN_W (VAL_W),
      .PARTS(PARTS)
  ) u_norm_sum (
      .clk     (clk),
      .adv     (adv),
      .in_terms(in_norms),
      .out_sums(tree_sums)
  );

  generate
    if (ALIGN > 0) begin : g_align
      reg [PARTS*TREE_W-1:0] delay_q[1:ALIGN];
      always @(posedge clk) begin
        if (adv) begin
          delay_q[1] <= tree_sums;
          for (i = 2; i <= ALIGN; i = i + 1) begin
            delay_q[i] <= delay_q[i-1];
          end
        end
      end
      assign norm_sum = delay_q[ALIGN];
    end else begin : g_direct
      assign norm_sum = tree_sums;
    end
  endgenerate

  // NOISE TERM
  // The larger of P_res (zero without a residual record) and 256 N_live. A P_res with a
  // bit at or above SMALL_W is the larger, so that flag is taken at stage 3 and stage 6
  // compares only the low bits. A smaller P_res has no bits above SMALL_W, so the noise
  // term takes the upper bits of P_res without a select.
  reg [VAL_W-1:0] pres_q[3:6];
  reg [6:3] pres_big_q;
  reg [LIVE_W-1:0] count_q;

  always @(posedge clk) begin
    if (adv) begin
      pres_q[3] <= in_pres;
      pres_big_q[3] <= |in_pres[VAL_W-1:SMALL_W];
      for (i = 4; i <= 6; i = i + 1) begin
        pres_q[i] <= pres_q[i-1];
        pres_big_q[i] <= pres_big_q[i-1];
      end
      count_q <= in_count;
    end
  end

  wire [SMALL_W-1:0] live_power = {count_q, 8'd0};
  wire [SMALL_W-1:0] pres_small = pres_q[6][SMALL_W-1:0];
  wire pres_wins = pres_big_q[6] || (pres_small > live_power);
  wire [VAL_W-1:0] noise = {pres_q[6][VAL_W-1:SMALL_W], pres_wins ? pres_small : live_power};

  // STAGE 7: PARTS OF THE EXPECTED POWER
  wire [PARTS*PART_W-1:0] noise_parts;
  reg [PARTS*PSUM_W-1:0] part_q;

  generate
    assign noise_parts[VAL_W-1:0] = noise;
    if (PARTS * PART_W > VAL_W) begin : g_noise_pad
      assign noise_parts[PARTS*PART_W-1:VAL_W] = {(PARTS * PART_W - VAL_W) {1'b0}};
    end

    for (p = 0; p < PARTS; p = p + 1) begin : g_psum
      always @(posedge clk) begin
        if (adv) begin
          part_q[p*PSUM_W+:PSUM_W] <= {1'b0, norm_sum[p*TREE_W+:TREE_W]} +
              {{(TREE + 1) {1'b0}}, noise_parts[p*PART_W+:PART_W]};
        end
      end
    end
  endgenerate

  // STAGE 8: MANTISSA AND EXPONENT
  reg [SUM_W-1:0] total;

  always @(*) begin
    total = {SUM_W{1'b0}};
    for (i = 0; i < PARTS; i = i + 1) begin
      total = total + ({{(SUM_W - PSUM_W) {1'b0}}, part_q[i*PSUM_W+:PSUM_W]} << (i * PART_W));
    end
  end

  wire [CM_POW_MAN_W-1:0] epow_man;
  wire [CM_POW_EXP_W-1:0] epow_exp;
  reg [CM_POW_W-1:0] epow_q;

  cm_cond_fl #(
      .IN_W (SUM_W),
      .MAN_W(CM_POW_MAN_W),
      .EXP_W(CM_POW_EXP_W)
  ) u_cut (
      .in_value(total),
      .out_man (epow_man),
      .out_exp (epow_exp)
  );

  always @(posedge clk) begin
    if (adv) begin
      epow_q <= {epow_exp, epow_man};
    end
  end

  assign out_epow = epow_q;

endmodule
