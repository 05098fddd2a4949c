// Per-layer gain, SINR, error variance, unbias factor and LLR scaling, one layer per cycle.
module cm_solve_scalar #(
    parameter integer LAYERS = 16,
    parameter integer IDX_W  = 4
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        clear,
    input  wire                        en,
    input  wire                        in_valid,
    input  wire [           IDX_W-1:0] in_layer,
    input  wire [LAYERS*LAYERS*64-1:0] in_inverse,  // M: row k, entry j at [64(k L + j)]
    input  wire [        LAYERS*4-1:0] in_shift,    // c_j
    input  wire [       LAYERS*27-1:0] in_kappa,    // kap_j, F16
    input  wire [       LAYERS*32-1:0] in_lambda,   // lam_j, F16
    input  wire [       LAYERS*32-1:0] in_omega,    // omg_j, F16
    input  wire [        LAYERS*3-1:0] in_mod,
    output wire                        out_valid,
    output wire [           IDX_W-1:0] out_layer,
    output wire [                15:0] out_mu,
    output wire [                23:0] out_var,
    output wire [                31:0] out_sinr,
    output wire [                15:0] out_unb,
    output wire [                 5:0] out_uexp,
    output wire [                15:0] out_llrm,
    output wire [                 4:0] out_llrs
);

  // verilator lint_off UNUSEDPARAM
  `include "cm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DEPTH = 30;
  localparam [24:0] ONE24 = 25'd16777216;
  localparam integer GROUPS = (LAYERS + 3) / 4;

  // PIPELINE CONTROL AND CARRIED VALUES
  reg [DEPTH:1] valid_q;
  reg [IDX_W-1:0] layer_q[1:DEPTH];
  reg [26:0] kappa_q[1:12];
  reg [31:0] lambda_q[1:17];
  reg [2:0] mod_q[1:27];
  integer p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {DEPTH{1'b0}};
    end else if (clear) begin
      valid_q <= {DEPTH{1'b0}};
    end else if (en) begin
      valid_q <= {valid_q[DEPTH-1:1], in_valid};
    end
  end

  always @(posedge clk) begin
    if (en) begin
      layer_q[1]  <= in_layer;
      kappa_q[1]  <= in_kappa[27*in_layer+:27];
      lambda_q[1] <= in_lambda[32*in_layer+:32];
      mod_q[1]    <= in_mod[3*in_layer+:3];
      for (p = 2; p <= DEPTH; p = p + 1) layer_q[p] <= layer_q[p-1];
      for (p = 2; p <= 12; p = p + 1) kappa_q[p] <= kappa_q[p-1];
      for (p = 2; p <= 17; p = p + 1) lambda_q[p] <= lambda_q[p-1];
      for (p = 2; p <= 27; p = p + 1) mod_q[p] <= mod_q[p-1];
    end
  end

  // Q1 ROW SELECT
  reg [LAYERS*64-1:0] q1_row;
  reg [3:0] q1_shift;

  always @(posedge clk) begin
    if (en) begin
      q1_row   <= in_inverse[in_layer*LAYERS*64+:LAYERS*64];
      q1_shift <= in_shift[4*in_layer+:4];
    end
  end

  // Q2 N = sat27(M 2^(8 - c)), F24
  function automatic [26:0] scale_entry;
    input [31:0] value;
    input [3:0] shift;
    reg signed [40:0] wide;
    begin
      if (shift <= 4'd8) begin
        wide = $signed({{9{value[31]}}, value}) <<< (4'd8 - shift);
      end else begin
        wide = $signed({{9{value[31]}}, value}) >>> (shift - 4'd9);
        wide = (wide + 41'sd1) >>> 1;
      end
      if (wide > 41'sd67108863) scale_entry = 27'sd67108863;
      else if (wide < -41'sd67108864) scale_entry = -27'sd67108864;
      else scale_entry = wide[26:0];
    end
  endfunction

  reg [LAYERS*54-1:0] q2_n;  // {Q, I} 27 bits each
  integer j;

  always @(posedge clk) begin
    if (en) begin
      for (j = 0; j < LAYERS; j = j + 1) begin
        q2_n[54*j+:54] <= {
          scale_entry(q1_row[64*j+32+:32], q1_shift), scale_entry(q1_row[64*j+:32], q1_shift)
        };
      end
    end
  end

  // Q3, Q4 kap_k Re N_kk AND |N_kj|^2
  wire [26:0] q2_diag = q2_n[54*layer_q[2]+:27];
  wire [54:0] q4_aprod;
  wire [54:0] q4_n2[0:LAYERS-1];

  cm_chol_mul #(
      .A_W     (27),
      .B_W     (27),
      .A_SIGNED(0),
      .B_SIGNED(1),
      .P_W     (55)
  ) u_alpha (
      .clk(clk),
      .en (en),
      .a  (kappa_q[2]),
      .b  (q2_diag),
      .p  (q4_aprod)
  );

  genvar gj;
  generate
    for (gj = 0; gj < LAYERS; gj = gj + 1) begin : g_norm
      cm_chol_dot #(
          .W  (27),
          .SUB(0),
          .P_W(55)
      ) u_n2 (
          .clk(clk),
          .en (en),
          .a0 (q2_n[54*gj+:27]),
          .b0 (q2_n[54*gj+:27]),
          .a1 (q2_n[54*gj+27+:27]),
          .b1 (q2_n[54*gj+27+:27]),
          .p  (q4_n2[gj])
      );
    end
  endgenerate

  // Q5 ALPHA = 1 - MU IN F24, AND t' = |N|^2 kap_j STARTS
  wire signed [54:0] alpha_round = ($signed(q4_aprod) + 55'sd32768) >>> 16;
  reg [24:0] q5_alpha;
  wire [81:0] q6_tprod[0:LAYERS-1];

  always @(posedge clk) begin
    if (en) begin
      if (alpha_round < 0) q5_alpha <= 25'd0;
      else if (alpha_round > $signed({30'd0, ONE24})) q5_alpha <= ONE24;
      else q5_alpha <= alpha_round[24:0];
    end
  end

  generate
    for (gj = 0; gj < LAYERS; gj = gj + 1) begin : g_tprod
      cm_chol_mul #(
          .A_W     (55),
          .B_W     (27),
          .A_SIGNED(0),
          .B_SIGNED(0),
          .P_W     (82),
          .RND     (39)
      ) u_t (
          .clk(clk),
          .en (en),
          .a  (q4_n2[gj]),
          .b  (in_kappa[27*gj+:27]),
          .p  (q6_tprod[gj])
      );
    end
  endgenerate

  // Q6 m24
  reg [24:0] q6_alpha;
  reg [24:0] q6_m24;

  always @(posedge clk) begin
    if (en) begin
      q6_alpha <= q5_alpha;
      q6_m24   <= ONE24 - q5_alpha;
    end
  end

  // Q7 t', mu, and the products of m24 start
  reg [31:0] q7_t[0:LAYERS-1];
  reg [15:0] q7_mu;
  // The product's low bits are dropped by the rounding shift.
  // verilator lint_off UNUSEDSIGNAL
  wire [49:0] q8_mprod;
  // verilator lint_on UNUSEDSIGNAL
  // The product's low bits are dropped by the rounding shift.
  // verilator lint_off UNUSEDSIGNAL
  wire [49:0] q8_msq;
  // verilator lint_on UNUSEDSIGNAL
  // Rounding drops the low bits of these sums.
  // verilator lint_off UNUSEDSIGNAL
  wire [24:0] mu_round = q6_m24 + 25'd128;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (en) begin
      for (j = 0; j < LAYERS; j = j + 1) begin
        q7_t[j] <= (q6_tprod[j][81:72] != 10'd0) ? 32'hffffffff : q6_tprod[j][71:40];
      end
      q7_mu <= (mu_round[24:8] > 17'd65535) ? 16'hffff : mu_round[23:8];
    end
  end

  cm_chol_mul #(
      .A_W     (25),
      .B_W     (25),
      .A_SIGNED(0),
      .B_SIGNED(0),
      .P_W     (50),
      .RND     (23)
  ) u_mprod (
      .clk(clk),
      .en (en),
      .a  (q6_m24),
      .b  (q6_alpha),
      .p  (q8_mprod)
  );

  cm_chol_mul #(
      .A_W     (25),
      .B_W     (25),
      .A_SIGNED(0),
      .B_SIGNED(0),
      .P_W     (50),
      .RND     (23)
  ) u_msq (
      .clk(clk),
      .en (en),
      .a  (q6_m24),
      .b  (q6_m24),
      .p  (q8_msq)
  );

  // Q8, Q9 omg_j t'_kj
  wire [63:0] q9_sprod[0:LAYERS-1];

  generate
    for (gj = 0; gj < LAYERS; gj = gj + 1) begin : g_sprod
      cm_chol_mul #(
          .A_W     (32),
          .B_W     (32),
          .A_SIGNED(0),
          .B_SIGNED(0),
          .P_W     (64),
          .RND     (15)
      ) u_s (
          .clk(clk),
          .en (en),
          .a  (in_omega[32*gj+:32]),
          .b  (q7_t[gj]),
          .p  (q9_sprod[gj])
      );
    end
  endgenerate

  reg [15:0] mu_q[8:30];

  always @(posedge clk) begin
    if (en) begin
      mu_q[8] <= q7_mu;
      for (p = 9; p <= 30; p = p + 1) mu_q[p] <= mu_q[p-1];
    end
  end

  // Q9 ma, mu^2
  reg [26:0] ma_q[9:16];
  reg [25:0] q9_mu2;

  always @(posedge clk) begin
    if (en) begin
      ma_q[9] <= {1'b0, q8_mprod[49:24]};
      for (p = 10; p <= 16; p = p + 1) ma_q[p] <= ma_q[p-1];
      q9_mu2 <= q8_msq[49:24];
    end
  end

  // Q10 s_kj = rhu(omg_j t'_kj, 16), zero for j = k
  reg [47:0] q10_s[0:LAYERS-1];

  always @(posedge clk) begin
    if (en) begin
      for (j = 0; j < LAYERS; j = j + 1) begin
        q10_s[j] <= (j[IDX_W-1:0] == layer_q[9]) ? 48'd0 : q9_sprod[j][63:16];
      end
    end
  end

  // Q10, Q11 num = rhu(mu^2 lam, 16)
  // The product's low bits are dropped by the rounding shift.
  // verilator lint_off UNUSEDSIGNAL
  wire [57:0] q11_numprod;
  // verilator lint_on UNUSEDSIGNAL

  cm_chol_mul #(
      .A_W     (26),
      .B_W     (32),
      .A_SIGNED(0),
      .B_SIGNED(0),
      .P_W     (58),
      .RND     (15)
  ) u_num (
      .clk(clk),
      .en (en),
      .a  (q9_mu2),
      .b  (lambda_q[9]),
      .p  (q11_numprod)
  );

  // Q11 PARTIAL SUMS OF FOUR
  reg [49:0] q11_group[0:GROUPS-1];
  reg [49:0] group_sum[0:GROUPS-1];
  integer g;
  integer m;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_sum[g] = 50'd0;
      for (m = 4 * g; m < 4 * g + 4; m = m + 1) begin
        if (m < LAYERS) group_sum[g] = group_sum[g] + {2'b00, q10_s[m]};
      end
    end
  end

  always @(posedge clk) begin
    if (en) begin
      for (g = 0; g < GROUPS; g = g + 1) q11_group[g] <= group_sum[g];
    end
  end

  // Q12 TOTAL, usat52, and num
  reg [51:0] q12_total;
  reg [53:0] total_sum;
  reg [41:0] num_q[12:24];
  integer t;

  always @(*) begin
    total_sum = 54'd0;
    for (t = 0; t < GROUPS; t = t + 1) total_sum = total_sum + {4'd0, q11_group[t]};
  end

  always @(posedge clk) begin
    if (en) begin
      q12_total <= (total_sum[53:52] != 2'b00) ? {52{1'b1}} : total_sum[51:0];
      num_q[12] <= q11_numprod[57:16];
      for (p = 13; p <= 24; p = p + 1) num_q[p] <= num_q[p-1];
    end
  end

  // Q13, Q14 INTERFERENCE TERM
  // The product's low bits are dropped by the rounding shift.
  // verilator lint_off UNUSEDSIGNAL
  wire [78:0] q14_iprod;
  // verilator lint_on UNUSEDSIGNAL

  cm_chol_mul #(
      .A_W     (52),
      .B_W     (27),
      .A_SIGNED(0),
      .B_SIGNED(0),
      .P_W     (79),
      .RND     (15)
  ) u_interference (
      .clk(clk),
      .en (en),
      .a  (q12_total),
      .b  (kappa_q[12]),
      .p  (q14_iprod)
  );

  // Q15, Q16 DENOMINATOR
  reg  [47:0] q15_i;
  reg  [47:0] q16_den;
  wire [48:0] den_sum = {22'd0, ma_q[15]} + {1'b0, q15_i};

  always @(posedge clk) begin
    if (en) begin
      q15_i   <= (q14_iprod[78:64] != 15'd0) ? {48{1'b1}} : q14_iprod[63:16];
      q16_den <= den_sum[48] ? {48{1'b1}} : den_sum[47:0];
    end
  end

  // Q17 TO Q23 RECIPROCALS
  reg  [47:0] q17_den_x;
  reg  [31:0] q17_lambda_x;
  reg  [15:0] q17_mu_x;
  wire [17:0] den_y;
  wire [ 5:0] den_e;
  wire [17:0] lambda_y;
  wire [ 5:0] lambda_e;
  wire [17:0] mu_y;
  wire [ 5:0] mu_e;
  reg  [47:0] den_q        [17:24];
  reg         lambda_zero_q[17:26];

  always @(posedge clk) begin
    if (en) begin
      q17_den_x <= (q16_den == 48'd0) ? 48'd1 : q16_den;
      q17_lambda_x <= (lambda_q[16] == 32'd0) ? 32'd1 : lambda_q[16];
      q17_mu_x <= (mu_q[16] == 16'd0) ? 16'd1 : mu_q[16];
      den_q[17] <= q16_den;
      lambda_zero_q[17] <= (lambda_q[16] == 32'd0);
      for (p = 18; p <= 24; p = p + 1) den_q[p] <= den_q[p-1];
      for (p = 18; p <= 26; p = p + 1) lambda_zero_q[p] <= lambda_zero_q[p-1];
    end
  end

  cm_recip #(
      .IN_W(48)
  ) u_recip_den (
      .clk  (clk),
      .en   (en),
      .in_x (q17_den_x),
      .out_y(den_y),
      .out_e(den_e)
  );

  cm_recip #(
      .IN_W(32)
  ) u_recip_lambda (
      .clk  (clk),
      .en   (en),
      .in_x (q17_lambda_x),
      .out_y(lambda_y),
      .out_e(lambda_e)
  );

  cm_recip #(
      .IN_W(16)
  ) u_recip_mu (
      .clk  (clk),
      .en   (en),
      .in_x (q17_mu_x),
      .out_y(mu_y),
      .out_e(mu_e)
  );

  // Q24, Q25 SINR AND VARIANCE PRODUCTS; UNBIAS FROM THE GAIN RECIPROCAL
  wire [59:0] q25_sprod;
  wire [65:0] q25_vprod;
  reg  [ 5:0] den_e_q                         [24:25];
  reg  [ 5:0] lambda_e_q                      [24:25];
  reg         num_zero_q                      [24:25];
  reg         den_zero_q                      [24:25];
  reg  [15:0] unb_q                           [24:30];
  reg  [ 5:0] uexp_q                          [24:30];
  // verilator lint_off UNUSEDSIGNAL
  wire [17:0] unb_round = (mu_y + 18'd2) >> 2;
  // verilator lint_on UNUSEDSIGNAL

  cm_chol_mul #(
      .A_W     (42),
      .B_W     (18),
      .A_SIGNED(0),
      .B_SIGNED(0),
      .P_W     (60)
  ) u_sinr (
      .clk(clk),
      .en (en),
      .a  (num_q[23]),
      .b  (den_y),
      .p  (q25_sprod)
  );

  cm_chol_mul #(
      .A_W     (48),
      .B_W     (18),
      .A_SIGNED(0),
      .B_SIGNED(0),
      .P_W     (66)
  ) u_var (
      .clk(clk),
      .en (en),
      .a  (den_q[23]),
      .b  (lambda_y),
      .p  (q25_vprod)
  );

  always @(posedge clk) begin
    if (en) begin
      den_e_q[24] <= den_e;
      den_e_q[25] <= den_e_q[24];
      lambda_e_q[24] <= lambda_e;
      lambda_e_q[25] <= lambda_e_q[24];
      num_zero_q[24] <= (num_q[23] == 42'd0);
      num_zero_q[25] <= num_zero_q[24];
      den_zero_q[24] <= (den_q[23] == 48'd0);
      den_zero_q[25] <= den_zero_q[24];
      if (mu_q[23] == 16'd0) begin
        unb_q[24]  <= 16'd0;
        uexp_q[24] <= 6'd0;
      end else if (unb_round == 18'd32768) begin
        unb_q[24]  <= 16'd16384;
        uexp_q[24] <= 6'd17 - mu_e;
      end else begin
        unb_q[24]  <= unb_round[15:0];
        uexp_q[24] <= 6'd16 - mu_e;
      end
      for (p = 25; p <= 30; p = p + 1) begin
        unb_q[p]  <= unb_q[p-1];
        uexp_q[p] <= uexp_q[p-1];
      end
    end
  end

  // Q26 SINR AND VARIANCE
  wire [60:0] sinr_wide = (({1'b0, q25_sprod} >> (den_e_q[25] + 6'd4)) + 61'd1) >> 1;
  wire [66:0] var_wide = (({1'b0, q25_vprod} >> lambda_e_q[25]) + 67'd1) >> 1;
  reg [31:0] sinr_q[26:30];
  reg [23:0] var_q[26:30];

  always @(posedge clk) begin
    if (en) begin
      if (num_zero_q[25]) sinr_q[26] <= 32'd0;
      else if (den_zero_q[25]) sinr_q[26] <= 32'hffffffff;
      else if (sinr_wide > 61'hffffffff) sinr_q[26] <= 32'hffffffff;
      else sinr_q[26] <= sinr_wide[31:0];
      if (lambda_zero_q[25] || (var_wide > 67'hffffff)) var_q[26] <= 24'hffffff;
      else var_q[26] <= var_wide[23:0];
      for (p = 27; p <= 30; p = p + 1) begin
        sinr_q[p] <= sinr_q[p-1];
        var_q[p]  <= var_q[p-1];
      end
    end
  end

  // Q27 TO Q30 LLR MULTIPLIER AND SHIFT
  function automatic [5:0] msb32;
    input [31:0] value;
    integer b;
    begin
      msb32 = 6'd0;
      for (b = 0; b < 32; b = b + 1) if (value[b]) msb32 = b[5:0];
    end
  endfunction

  wire [ 5:0] sinr_e = msb32(sinr_q[26]);
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] sinr_up = sinr_q[26] << (6'd15 - sinr_e);
  wire [31:0] sinr_down = sinr_q[26] >> (sinr_e - 6'd15);
  // verilator lint_on UNUSEDSIGNAL
  reg  [15:0] q27_sh;
  reg  [ 5:0] q27_e;
  reg         q27_zero;
  reg  [15:0] q27_cn;
  reg  [ 2:0] q27_sn;

  always @(posedge clk) begin
    if (en) begin
      q27_sh   <= (sinr_e >= 6'd15) ? sinr_down[15:0] : sinr_up[15:0];
      q27_e    <= sinr_e;
      q27_zero <= (sinr_q[26] == 32'd0);
      case (mod_q[26])
        CM_MOD_QAM16: begin
          q27_cn <= 16'd52429;
          q27_sn <= 3'd3;
        end
        CM_MOD_QAM64: begin
          q27_cn <= 16'd49932;
          q27_sn <= 3'd5;
        end
        CM_MOD_QAM256: begin
          q27_cn <= 16'd49345;
          q27_sn <= 3'd7;
        end
        default: begin
          q27_cn <= 16'd32768;
          q27_sn <= 3'd0;
        end
      endcase
    end
  end

  reg [31:0] q28_prod;
  reg [ 5:0] q28_e;
  reg        q28_zero;
  reg [ 2:0] q28_sn;

  always @(posedge clk) begin
    if (en) begin
      q28_prod <= q27_sh * q27_cn;
      q28_e    <= q27_e;
      q28_zero <= q27_zero;
      q28_sn   <= q27_sn;
    end
  end

  reg  [16:0] q29_m;
  reg  [ 6:0] q29_z;
  reg         q29_zero;
  // verilator lint_off UNUSEDSIGNAL
  wire [32:0] m_hi = ({1'b0, q28_prod} + 33'd32768) >> 16;
  wire [32:0] m_lo = ({1'b0, q28_prod} + 33'd16384) >> 15;
  // verilator lint_on UNUSEDSIGNAL
  wire [16:0] m_pick = q28_prod[31] ? m_hi[16:0] : m_lo[16:0];
  wire [ 6:0] z_pick = (q28_prod[31] ? 7'd36 : 7'd37) + {4'd0, q28_sn} - {1'b0, q28_e};

  always @(posedge clk) begin
    if (en) begin
      if (m_pick == 17'd65536) begin
        q29_m <= 17'd32768;
        q29_z <= z_pick - 7'd1;
      end else begin
        q29_m <= m_pick;
        q29_z <= z_pick;
      end
      q29_zero <= q28_zero;
    end
  end

  reg  [15:0] q30_llrm;
  reg  [ 4:0] q30_llrs;
  wire [ 6:0] excess = q29_z - 7'd31;
  wire [17:0] m_half = {1'b0, q29_m} >> (excess - 7'd1);
  // verilator lint_off UNUSEDSIGNAL
  wire [17:0] m_shifted = (m_half + 18'd1) >> 1;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (en) begin
      if (q29_zero) begin
        q30_llrm <= 16'd0;
        q30_llrs <= 5'd31;
      end else if (q29_z > 7'd31) begin
        q30_llrm <= m_shifted[15:0];
        q30_llrs <= 5'd31;
      end else begin
        q30_llrm <= q29_m[15:0];
        q30_llrs <= q29_z[4:0];
      end
    end
  end

  assign out_valid = valid_q[DEPTH];
  assign out_layer = layer_q[DEPTH];
  assign out_mu    = mu_q[30];
  assign out_var   = var_q[30];
  assign out_sinr  = sinr_q[30];
  assign out_unb   = unb_q[30];
  assign out_uexp  = uexp_q[30];
  assign out_llrm  = q30_llrm;
  assign out_llrs  = q30_llrs;

endmodule
