// SINR and error-variance stages of the per-layer scalars, with the unbias factor.
module cm_solve_scalar_ratio #(
    parameter integer LAYERS = 16,
    parameter integer IDX_W  = 4
) (
    input  wire                 clk,
    input  wire                 en,
    input  wire [LAYERS*32-1:0] in_omega,    // omg_j, F16
    input  wire [LAYERS*32-1:0] in_t,        // t'_kj at Q7
    input  wire [         15:0] in_mu,       // mu_k at Q7
    input  wire [         49:0] in_mprod,    // m24 alpha at Q8
    input  wire [         49:0] in_msq,      // m24^2 at Q8
    input  wire [    IDX_W-1:0] layer9,      // k at Q9
    input  wire [         26:0] kappa12,     // kap_k at Q12
    input  wire [         31:0] lambda9,     // lam_k at Q9
    input  wire [         31:0] lambda16,    // lam_k at Q16
    output wire [         31:0] out_sinr26,  // SINR at Q26, for the LLR scale
    output wire [         31:0] out_sinr,
    output wire [         23:0] out_var,
    output wire [         15:0] out_mu,
    output wire [         15:0] out_unb,
    output wire [          5:0] out_uexp
);

  localparam integer GROUPS = (LAYERS + 3) / 4;

  integer j;
  integer p;

  // Q7 INPUTS
  wire [31:0] q7_t[0:LAYERS-1];
  wire [15:0] q7_mu = in_mu;
  // The product's low bits are dropped by the rounding shift.
  // verilator lint_off UNUSEDSIGNAL
  wire [49:0] q8_mprod = in_mprod;
  wire [49:0] q8_msq = in_msq;
  // verilator lint_on UNUSEDSIGNAL

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < LAYERS; gi = gi + 1) begin : g_in
      assign q7_t[gi] = in_t[32*gi+:32];
    end
  endgenerate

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
        q10_s[j] <= (j[IDX_W-1:0] == layer9) ? 48'd0 : q9_sprod[j][63:16];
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
      .b  (lambda9),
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
      .b  (kappa12),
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
      q17_lambda_x <= (lambda16 == 32'd0) ? 32'd1 : lambda16;
      q17_mu_x <= (mu_q[16] == 16'd0) ? 16'd1 : mu_q[16];
      den_q[17] <= q16_den;
      lambda_zero_q[17] <= (lambda16 == 32'd0);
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

  assign out_sinr26 = sinr_q[26];
  assign out_sinr   = sinr_q[30];
  assign out_var    = var_q[30];
  assign out_mu     = mu_q[30];
  assign out_unb    = unb_q[30];
  assign out_uexp   = uexp_q[30];

endmodule
