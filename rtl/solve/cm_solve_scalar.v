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
    output wire [                15:0] out_var,
    output wire [                31:0] out_sinr,
    output wire [                15:0] out_unb,
    output wire [                 5:0] out_uexp,
    output wire [                15:0] out_llrm,
    output wire [                 4:0] out_llrs
);

  // verilator lint_off UNUSEDPARAM
  `include "cm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DEPTH = 26;
  localparam [24:0] ONE24 = 25'd16777216;

  // PIPELINE CONTROL
  reg [DEPTH:1] valid_q;
  reg [IDX_W-1:0] layer_q[1:DEPTH];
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
      layer_q[1] <= in_layer;
      for (p = 2; p <= DEPTH; p = p + 1) layer_q[p] <= layer_q[p-1];
    end
  end

  // Q1 ROW SELECT
  reg [LAYERS*64-1:0] q1_row;
  reg [3:0] q1_shift;
  reg [26:0] q1_kappa;
  reg [31:0] q1_lambda;
  reg [2:0] q1_mod;

  always @(posedge clk) begin
    if (en) begin
      q1_row    <= in_inverse[in_layer*LAYERS*64+:LAYERS*64];
      q1_shift  <= in_shift[4*in_layer+:4];
      q1_kappa  <= in_kappa[27*in_layer+:27];
      q1_lambda <= in_lambda[32*in_layer+:32];
      q1_mod    <= in_mod[3*in_layer+:3];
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
  reg [26:0] q2_kappa;
  reg [31:0] q2_lambda;
  reg [2:0] q2_mod;
  integer j;

  always @(posedge clk) begin
    if (en) begin
      for (j = 0; j < LAYERS; j = j + 1) begin
        q2_n[54*j+:54] <= {
          scale_entry(q1_row[64*j+32+:32], q1_shift), scale_entry(q1_row[64*j+:32], q1_shift)
        };
      end
      q2_kappa  <= q1_kappa;
      q2_lambda <= q1_lambda;
      q2_mod    <= q1_mod;
    end
  end

  // Q3 PRODUCTS OF THE ROW
  wire [26:0] q2_diag = q2_n[54*layer_q[2]+:27];
  reg signed [54:0] q3_aprod;
  reg [53:0] q3_sq_i[0:LAYERS-1];
  reg [53:0] q3_sq_q[0:LAYERS-1];
  reg [26:0] q3_kappa;
  reg [31:0] q3_lambda;
  reg [2:0] q3_mod;

  always @(posedge clk) begin
    if (en) begin
      q3_aprod <= $signed({1'b0, q2_kappa}) * $signed(q2_diag);
      for (j = 0; j < LAYERS; j = j + 1) begin
        q3_sq_i[j] <= $signed(q2_n[54*j+:27]) * $signed(q2_n[54*j+:27]);
        q3_sq_q[j] <= $signed(q2_n[54*j+27+:27]) * $signed(q2_n[54*j+27+:27]);
      end
      q3_kappa  <= q2_kappa;
      q3_lambda <= q2_lambda;
      q3_mod    <= q2_mod;
    end
  end

  // Q4 ALPHA = 1 - MU IN F24
  wire signed [54:0] alpha_round = (q3_aprod + 55'sd32768) >>> 16;
  reg [24:0] q4_alpha;
  reg [54:0] q4_n2[0:LAYERS-1];
  reg [26:0] q4_kappa;
  reg [31:0] q4_lambda;
  reg [2:0] q4_mod;

  always @(posedge clk) begin
    if (en) begin
      if (alpha_round < 0) q4_alpha <= 25'd0;
      else if (alpha_round > $signed({30'd0, ONE24})) q4_alpha <= ONE24;
      else q4_alpha <= alpha_round[24:0];
      for (j = 0; j < LAYERS; j = j + 1) q4_n2[j] <= {1'b0, q3_sq_i[j]} + {1'b0, q3_sq_q[j]};
      q4_kappa  <= q3_kappa;
      q4_lambda <= q3_lambda;
      q4_mod    <= q3_mod;
    end
  end

  // Q5 t' = |N|^2 kap_j
  reg [24:0] q5_alpha;
  reg [24:0] q5_m24;
  reg [81:0] q5_tprod  [0:LAYERS-1];
  reg [26:0] q5_kappa;
  reg [31:0] q5_lambda;
  reg [ 2:0] q5_mod;

  always @(posedge clk) begin
    if (en) begin
      q5_alpha <= q4_alpha;
      q5_m24   <= ONE24 - q4_alpha;
      for (j = 0; j < LAYERS; j = j + 1) q5_tprod[j] <= q4_n2[j] * in_kappa[27*j+:27];
      q5_kappa  <= q4_kappa;
      q5_lambda <= q4_lambda;
      q5_mod    <= q4_mod;
    end
  end

  // Q6
  function automatic [31:0] round_t;
    input [81:0] value;
    reg [82:0] wide;
    begin
      wide = ({1'b0, value} + 83'd549755813888) >> 40;
      round_t = (wide > 83'hffffffff) ? 32'hffffffff : wide[31:0];
    end
  endfunction

  reg [31:0] q6_t[0:LAYERS-1];
  reg [49:0] q6_mprod;
  reg [49:0] q6_msq;
  reg [15:0] q6_mu;
  reg [26:0] q6_kappa;
  reg [31:0] q6_lambda;
  reg [2:0] q6_mod;
  // Rounding drops the low bits of these sums.
  // verilator lint_off UNUSEDSIGNAL
  wire [24:0] mu_round = q5_m24 + 25'd128;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (en) begin
      for (j = 0; j < LAYERS; j = j + 1) q6_t[j] <= round_t(q5_tprod[j]);
      q6_mprod  <= q5_m24 * q5_alpha;
      q6_msq    <= q5_m24 * q5_m24;
      q6_mu     <= (mu_round[24:8] > 17'd65535) ? 16'hffff : mu_round[23:8];
      q6_kappa  <= q5_kappa;
      q6_lambda <= q5_lambda;
      q6_mod    <= q5_mod;
    end
  end

  // Q7
  reg [26:0] q7_ma;
  reg [25:0] q7_mu2;
  reg [63:0] q7_sprod[0:LAYERS-1];
  reg [15:0] q7_mu;
  reg [26:0] q7_kappa;
  reg [31:0] q7_lambda;
  reg [2:0] q7_mod;
  // verilator lint_off UNUSEDSIGNAL
  wire [50:0] ma_round = {1'b0, q6_mprod} + 51'd8388608;
  wire [50:0] msq_round = {1'b0, q6_msq} + 51'd8388608;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (en) begin
      q7_ma  <= ma_round[50:24];
      q7_mu2 <= msq_round[49:24];
      for (j = 0; j < LAYERS; j = j + 1) begin
        q7_sprod[j] <= (j[IDX_W-1:0] == layer_q[6]) ? 64'd0 : in_omega[32*j+:32] * q6_t[j];
      end
      q7_mu     <= q6_mu;
      q7_kappa  <= q6_kappa;
      q7_lambda <= q6_lambda;
      q7_mod    <= q6_mod;
    end
  end

  // Q8
  reg [47:0] q8_s[0:LAYERS-1];
  reg [57:0] q8_numprod;
  reg [26:0] q8_ma;
  reg [15:0] q8_mu;
  reg [26:0] q8_kappa;
  reg [31:0] q8_lambda;
  reg [2:0] q8_mod;

  // verilator lint_off UNUSEDSIGNAL
  function automatic [47:0] round_s;
    input [63:0] value;
    reg [64:0] wide;
    begin
      wide = ({1'b0, value} + 65'd32768) >> 16;
      round_s = wide[47:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (en) begin
      for (j = 0; j < LAYERS; j = j + 1) q8_s[j] <= round_s(q7_sprod[j]);
      q8_numprod <= q7_mu2 * q7_lambda;
      q8_ma      <= q7_ma;
      q8_mu      <= q7_mu;
      q8_kappa   <= q7_kappa;
      q8_lambda  <= q7_lambda;
      q8_mod     <= q7_mod;
    end
  end

  // Q9 PARTIAL SUMS OF FOUR
  localparam integer GROUPS = (LAYERS + 3) / 4;
  reg [49:0] q9_group[0:GROUPS-1];
  reg [41:0] q9_num;
  reg [26:0] q9_ma;
  reg [15:0] q9_mu;
  reg [26:0] q9_kappa;
  reg [31:0] q9_lambda;
  reg [2:0] q9_mod;
  reg [49:0] group_sum[0:GROUPS-1];
  // verilator lint_off UNUSEDSIGNAL
  wire [58:0] num_round = {1'b0, q8_numprod} + 59'd32768;
  // verilator lint_on UNUSEDSIGNAL
  integer g;
  integer m;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_sum[g] = 50'd0;
      for (m = 4 * g; m < 4 * g + 4; m = m + 1) begin
        if (m < LAYERS) group_sum[g] = group_sum[g] + {2'b00, q8_s[m]};
      end
    end
  end

  always @(posedge clk) begin
    if (en) begin
      for (g = 0; g < GROUPS; g = g + 1) q9_group[g] <= group_sum[g];
      q9_num    <= num_round[57:16];
      q9_ma     <= q8_ma;
      q9_mu     <= q8_mu;
      q9_kappa  <= q8_kappa;
      q9_lambda <= q8_lambda;
      q9_mod    <= q8_mod;
    end
  end

  // Q10 TOTAL, usat52
  reg [51:0] q10_total;
  reg [41:0] q10_num;
  reg [26:0] q10_ma;
  reg [15:0] q10_mu;
  reg [26:0] q10_kappa;
  reg [31:0] q10_lambda;
  reg [2:0] q10_mod;
  reg [53:0] total_sum;
  integer t;

  always @(*) begin
    total_sum = 54'd0;
    for (t = 0; t < GROUPS; t = t + 1) total_sum = total_sum + {4'd0, q9_group[t]};
  end

  always @(posedge clk) begin
    if (en) begin
      q10_total  <= (total_sum[53:52] != 2'b00) ? {52{1'b1}} : total_sum[51:0];
      q10_num    <= q9_num;
      q10_ma     <= q9_ma;
      q10_mu     <= q9_mu;
      q10_kappa  <= q9_kappa;
      q10_lambda <= q9_lambda;
      q10_mod    <= q9_mod;
    end
  end

  // Q11, Q12 INTERFERENCE TERM
  reg  [78:0] q11_iprod;
  reg  [41:0] q11_num;
  reg  [26:0] q11_ma;
  reg  [15:0] q11_mu;
  reg  [31:0] q11_lambda;
  reg  [ 2:0] q11_mod;
  reg  [47:0] q12_i;
  reg  [41:0] q12_num;
  reg  [26:0] q12_ma;
  reg  [15:0] q12_mu;
  reg  [31:0] q12_lambda;
  reg  [ 2:0] q12_mod;
  // verilator lint_off UNUSEDSIGNAL
  wire [79:0] i_round = {1'b0, q11_iprod} + 80'd32768;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (en) begin
      q11_iprod  <= q10_total * q10_kappa;
      q11_num    <= q10_num;
      q11_ma     <= q10_ma;
      q11_mu     <= q10_mu;
      q11_lambda <= q10_lambda;
      q11_mod    <= q10_mod;
      q12_i      <= (i_round[79:64] != 16'd0) ? {48{1'b1}} : i_round[63:16];
      q12_num    <= q11_num;
      q12_ma     <= q11_ma;
      q12_mu     <= q11_mu;
      q12_lambda <= q11_lambda;
      q12_mod    <= q11_mod;
    end
  end

  // Q13 DENOMINATOR
  reg  [47:0] q13_den;
  reg  [41:0] q13_num;
  reg  [15:0] q13_mu;
  reg  [31:0] q13_lambda;
  reg  [ 2:0] q13_mod;
  wire [48:0] den_sum = {22'd0, q12_ma} + {1'b0, q12_i};

  always @(posedge clk) begin
    if (en) begin
      q13_den    <= den_sum[48] ? {48{1'b1}} : den_sum[47:0];
      q13_num    <= q12_num;
      q13_mu     <= q12_mu;
      q13_lambda <= q12_lambda;
      q13_mod    <= q12_mod;
    end
  end

  // Q14 TO Q20 RECIPROCALS
  reg  [47:0] q14_den_x;
  reg  [31:0] q14_lambda_x;
  reg  [15:0] q14_mu_x;
  wire [17:0] den_y;
  wire [ 5:0] den_e;
  wire [17:0] lambda_y;
  wire [ 5:0] lambda_e;
  wire [17:0] mu_y;
  wire [ 5:0] mu_e;

  always @(posedge clk) begin
    if (en) begin
      q14_den_x    <= (q13_den == 48'd0) ? 48'd1 : q13_den;
      q14_lambda_x <= (q13_lambda == 32'd0) ? 32'd1 : q13_lambda;
      q14_mu_x     <= (q13_mu == 16'd0) ? 16'd1 : q13_mu;
    end
  end

  cm_recip #(
      .IN_W(48)
  ) u_recip_den (
      .clk  (clk),
      .en   (en),
      .in_x (q14_den_x),
      .out_y(den_y),
      .out_e(den_e)
  );

  cm_recip #(
      .IN_W(32)
  ) u_recip_lambda (
      .clk  (clk),
      .en   (en),
      .in_x (q14_lambda_x),
      .out_y(lambda_y),
      .out_e(lambda_e)
  );

  cm_recip #(
      .IN_W(16)
  ) u_recip_mu (
      .clk  (clk),
      .en   (en),
      .in_x (q14_mu_x),
      .out_y(mu_y),
      .out_e(mu_e)
  );

  // Values waiting for the cells, q13 to q20
  reg [47:0] wait_den[14:20];
  reg [41:0] wait_num[14:20];
  reg [15:0] wait_mu[14:20];
  reg wait_lambda_zero[14:20];
  reg [2:0] wait_mod[14:20];

  always @(posedge clk) begin
    if (en) begin
      wait_den[14] <= q13_den;
      wait_num[14] <= q13_num;
      wait_mu[14] <= q13_mu;
      wait_lambda_zero[14] <= (q13_lambda == 32'd0);
      wait_mod[14] <= q13_mod;
      for (p = 15; p <= 20; p = p + 1) begin
        wait_den[p] <= wait_den[p-1];
        wait_num[p] <= wait_num[p-1];
        wait_mu[p] <= wait_mu[p-1];
        wait_lambda_zero[p] <= wait_lambda_zero[p-1];
        wait_mod[p] <= wait_mod[p-1];
      end
    end
  end

  // Q21 PRODUCTS
  reg [59:0] q21_sprod;
  reg [65:0] q21_vprod;
  reg [ 5:0] q21_den_e;
  reg [ 5:0] q21_lambda_e;
  reg        q21_num_zero;
  reg        q21_den_zero;
  reg        q21_lambda_zero;
  reg [15:0] q21_mu;
  reg [17:0] q21_mu_y;
  reg [ 5:0] q21_mu_e;
  reg [ 2:0] q21_mod;

  always @(posedge clk) begin
    if (en) begin
      q21_sprod       <= wait_num[20] * den_y;
      q21_vprod       <= wait_den[20] * lambda_y;
      q21_den_e       <= den_e;
      q21_lambda_e    <= lambda_e;
      q21_num_zero    <= (wait_num[20] == 42'd0);
      q21_den_zero    <= (wait_den[20] == 48'd0);
      q21_lambda_zero <= wait_lambda_zero[20];
      q21_mu          <= wait_mu[20];
      q21_mu_y        <= mu_y;
      q21_mu_e        <= mu_e;
      q21_mod         <= wait_mod[20];
    end
  end

  // Q22 SINR, VARIANCE, UNBIAS
  reg  [31:0] q22_sinr;
  reg  [15:0] q22_var;
  reg  [15:0] q22_unb;
  reg  [ 5:0] q22_uexp;
  reg  [15:0] q22_mu;
  reg  [ 2:0] q22_mod;
  wire [60:0] sinr_wide = (({1'b0, q21_sprod} >> q21_den_e) + 61'd1) >> 1;
  wire [66:0] var_wide = (({1'b0, q21_vprod} >> (q21_lambda_e + 6'd8)) + 67'd1) >> 1;
  wire [17:0] unb_round = (q21_mu_y + 18'd2) >> 2;

  always @(posedge clk) begin
    if (en) begin
      if (q21_num_zero) q22_sinr <= 32'd0;
      else if (q21_den_zero) q22_sinr <= 32'hffffffff;
      else if (sinr_wide > 61'hffffffff) q22_sinr <= 32'hffffffff;
      else q22_sinr <= sinr_wide[31:0];
      if (q21_lambda_zero || (var_wide > 67'hffff)) q22_var <= 16'hffff;
      else q22_var <= var_wide[15:0];
      if (q21_mu == 16'd0) begin
        q22_unb  <= 16'd0;
        q22_uexp <= 6'd0;
      end else if (unb_round == 18'd32768) begin
        q22_unb  <= 16'd16384;
        q22_uexp <= 6'd17 - q21_mu_e;
      end else begin
        q22_unb  <= unb_round[15:0];
        q22_uexp <= 6'd16 - q21_mu_e;
      end
      q22_mu  <= q21_mu;
      q22_mod <= q21_mod;
    end
  end

  // Q23 TO Q26 LLR MULTIPLIER AND SHIFT
  function automatic [5:0] msb32;
    input [31:0] value;
    integer b;
    begin
      msb32 = 6'd0;
      for (b = 0; b < 32; b = b + 1) if (value[b]) msb32 = b[5:0];
    end
  endfunction

  reg  [15:0] q23_sh;
  reg  [ 5:0] q23_e;
  reg         q23_zero;
  reg  [15:0] q23_cn;
  reg  [ 2:0] q23_sn;
  reg  [31:0] q23_sinr;
  reg  [15:0] q23_var;
  reg  [15:0] q23_unb;
  reg  [ 5:0] q23_uexp;
  reg  [15:0] q23_mu;
  wire [ 5:0] sinr_e = msb32(q22_sinr);
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] sinr_up = q22_sinr << (6'd15 - sinr_e);
  wire [31:0] sinr_down = q22_sinr >> (sinr_e - 6'd15);
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (en) begin
      q23_sh   <= (sinr_e >= 6'd15) ? sinr_down[15:0] : sinr_up[15:0];
      q23_e    <= sinr_e;
      q23_zero <= (q22_sinr == 32'd0);
      case (q22_mod)
        CM_MOD_QAM16: begin
          q23_cn <= 16'd52429;
          q23_sn <= 3'd3;
        end
        CM_MOD_QAM64: begin
          q23_cn <= 16'd49932;
          q23_sn <= 3'd5;
        end
        CM_MOD_QAM256: begin
          q23_cn <= 16'd49345;
          q23_sn <= 3'd7;
        end
        default: begin
          q23_cn <= 16'd32768;
          q23_sn <= 3'd0;
        end
      endcase
      q23_sinr <= q22_sinr;
      q23_var  <= q22_var;
      q23_unb  <= q22_unb;
      q23_uexp <= q22_uexp;
      q23_mu   <= q22_mu;
    end
  end

  reg [31:0] q24_prod;
  reg [ 5:0] q24_e;
  reg        q24_zero;
  reg [ 2:0] q24_sn;
  reg [31:0] q24_sinr;
  reg [15:0] q24_var;
  reg [15:0] q24_unb;
  reg [ 5:0] q24_uexp;
  reg [15:0] q24_mu;

  always @(posedge clk) begin
    if (en) begin
      q24_prod <= q23_sh * q23_cn;
      q24_e    <= q23_e;
      q24_zero <= q23_zero;
      q24_sn   <= q23_sn;
      q24_sinr <= q23_sinr;
      q24_var  <= q23_var;
      q24_unb  <= q23_unb;
      q24_uexp <= q23_uexp;
      q24_mu   <= q23_mu;
    end
  end

  reg  [16:0] q25_m;
  reg  [ 6:0] q25_z;
  reg         q25_zero;
  reg  [31:0] q25_sinr;
  reg  [15:0] q25_var;
  reg  [15:0] q25_unb;
  reg  [ 5:0] q25_uexp;
  reg  [15:0] q25_mu;
  // verilator lint_off UNUSEDSIGNAL
  wire [32:0] m_hi = ({1'b0, q24_prod} + 33'd32768) >> 16;
  wire [32:0] m_lo = ({1'b0, q24_prod} + 33'd16384) >> 15;
  // verilator lint_on UNUSEDSIGNAL
  wire [16:0] m_pick = q24_prod[31] ? m_hi[16:0] : m_lo[16:0];
  wire [ 6:0] z_pick = (q24_prod[31] ? 7'd40 : 7'd41) + {4'd0, q24_sn} - {1'b0, q24_e};

  always @(posedge clk) begin
    if (en) begin
      if (m_pick == 17'd65536) begin
        q25_m <= 17'd32768;
        q25_z <= z_pick - 7'd1;
      end else begin
        q25_m <= m_pick;
        q25_z <= z_pick;
      end
      q25_zero <= q24_zero;
      q25_sinr <= q24_sinr;
      q25_var  <= q24_var;
      q25_unb  <= q24_unb;
      q25_uexp <= q24_uexp;
      q25_mu   <= q24_mu;
    end
  end

  reg  [15:0] q26_llrm;
  reg  [ 4:0] q26_llrs;
  reg  [31:0] q26_sinr;
  reg  [15:0] q26_var;
  reg  [15:0] q26_unb;
  reg  [ 5:0] q26_uexp;
  reg  [15:0] q26_mu;
  wire [ 6:0] excess = q25_z - 7'd31;
  wire [17:0] m_half = {1'b0, q25_m} >> (excess - 7'd1);
  // verilator lint_off UNUSEDSIGNAL
  wire [17:0] m_shifted = (m_half + 18'd1) >> 1;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (en) begin
      if (q25_zero) begin
        q26_llrm <= 16'd0;
        q26_llrs <= 5'd31;
      end else if (q25_z > 7'd31) begin
        q26_llrm <= m_shifted[15:0];
        q26_llrs <= 5'd31;
      end else begin
        q26_llrm <= q25_m[15:0];
        q26_llrs <= q25_z[4:0];
      end
      q26_sinr <= q25_sinr;
      q26_var  <= q25_var;
      q26_unb  <= q25_unb;
      q26_uexp <= q25_uexp;
      q26_mu   <= q25_mu;
    end
  end

  assign out_valid = valid_q[DEPTH];
  assign out_layer = layer_q[DEPTH];
  assign out_mu    = q26_mu;
  assign out_var   = q26_var;
  assign out_sinr  = q26_sinr;
  assign out_unb   = q26_unb;
  assign out_uexp  = q26_uexp;
  assign out_llrm  = q26_llrm;
  assign out_llrs  = q26_llrs;

endmodule
