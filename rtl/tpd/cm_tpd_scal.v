// Per-update scalars of a deprecoded allocation: output factor, SINR and LLR scale.
module cm_tpd_scal (
    clk,
    rst_n,
    ctl_clear,
    start,
    start_upd,
    start_sm,
    start_sq,
    start_nprb,
    start_rn,
    start_kn,
    start_mod,
    busy,
    res_valid,
    res_upd,
    res_f,
    res_e,
    res_llrm,
    res_llrs
);

  // Shared constant file: most of its names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_tpd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SMW = CM_TPD_SM_W;
  localparam integer SQW = CM_TPD_SQ_W;
  localparam integer NW = 50;  // num and den
  localparam integer RECIP_LAT = 6;
  localparam integer STAGES = 10 + RECIP_LAT;
  localparam integer KN_LAT = 3 + RECIP_LAT;  // start to the reciprocal outputs

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire start;
  input wire start_upd;
  input wire [SMW-1:0] start_sm;
  input wire [SQW-1:0] start_sq;
  input wire [8:0] start_nprb;
  input wire [24:0] start_rn;
  input wire [15:0] start_kn;
  input wire [2:0] start_mod;
  output wire busy;
  output wire res_valid;
  output wire res_upd;
  output reg [16:0] res_f;
  output reg [3:0] res_e;
  output reg [15:0] res_llrm;
  output reg [4:0] res_llrs;

  // TOKEN CHAIN
  reg [STAGES-1:0] valid_q;
  reg [STAGES-1:0] upd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
      upd_q   <= {STAGES{1'b0}};
    end else if (ctl_clear) begin
      valid_q <= {STAGES{1'b0}};
      upd_q   <= {STAGES{1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-2:0], start};
      upd_q   <= {upd_q[STAGES-2:0], start_upd};
    end
  end

  assign busy = |valid_q;
  assign res_valid = valid_q[STAGES-1];
  assign res_upd = upd_q[STAGES-1];

  // S1: INPUTS
  reg [SMW-1:0] s1_sm;
  reg [SQW-1:0] s1_sq;
  reg [8:0] s1_n;
  reg [24:0] s1_rn;

  always @(posedge clk) begin
    s1_sm <= start_sm;
    s1_sq <= start_sq;
    s1_n  <= start_nprb;
    s1_rn <= start_rn;
  end

  // S2: PRODUCTS
  reg [  49:0] s2_pmu;
  reg [NW-1:0] s2_msq;
  reg [  NW:0] s2_nsq;

  always @(posedge clk) begin
    s2_pmu <= s1_sm * s1_rn;
    s2_msq <= s1_sm * s1_sm;
    s2_nsq <= s1_n * s1_sq;
  end

  // S3: AVERAGE GAIN AND SINR TERMS
  // The products fit: Sm below 2^25 gives Sm RN below 2^49 and N Sq below 2^50.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  49:0] mu_round = s2_pmu + 50'h800000;
  wire [  NW:0] den_full = s2_nsq - {1'b0, s2_msq};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  25:0] mu_wide = mu_round[49:24];
  wire [  15:0] mu_avg = (mu_wide > 26'd65535) ? 16'hFFFF : mu_wide[15:0];

  reg  [  15:0] s3_mu;
  reg  [NW-1:0] s3_den;
  reg  [NW-1:0] s3_num;

  always @(posedge clk) begin
    s3_mu  <= mu_avg;
    s3_den <= den_full[NW-1:0];
    s3_num <= s2_msq;
  end

  // RECIPROCALS
  wire [17:0] mu_y;
  // The exponent of a 16-bit input is below 16.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 5:0] mu_e;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [17:0] den_y;
  wire [ 5:0] den_e;

  cm_recip #(
      .IN_W(16)
  ) u_mu_recip (
      .clk  (clk),
      .en   (1'b1),
      .in_x ((s3_mu == 16'd0) ? 16'd1 : s3_mu),
      .out_y(mu_y),
      .out_e(mu_e)
  );

  cm_recip #(
      .IN_W(NW)
  ) u_den_recip (
      .clk  (clk),
      .en   (1'b1),
      .in_x ((s3_den == {NW{1'b0}}) ? {{(NW - 1) {1'b0}}, 1'b1} : s3_den),
      .out_y(den_y),
      .out_e(den_e)
  );

  // side values ride along the reciprocal latency
  reg [NW-1:0] dl_num[0:RECIP_LAT-1];
  reg dl_mu_zero[0:RECIP_LAT-1];
  reg dl_den_zero[0:RECIP_LAT-1];
  reg [15:0] dl_kn[0:KN_LAT-1];
  reg [2:0] dl_mod[0:KN_LAT-1];
  integer k;

  always @(posedge clk) begin
    dl_kn[0] <= start_kn;
    dl_mod[0] <= start_mod;
    dl_num[0] <= s3_num;
    dl_mu_zero[0] <= (s3_mu == 16'd0);
    dl_den_zero[0] <= (s3_den == {NW{1'b0}});
    for (k = 1; k < RECIP_LAT; k = k + 1) begin
      dl_num[k] <= dl_num[k-1];
      dl_mu_zero[k] <= dl_mu_zero[k-1];
      dl_den_zero[k] <= dl_den_zero[k-1];
    end
    for (k = 1; k < KN_LAT; k = k + 1) begin
      dl_kn[k]  <= dl_kn[k-1];
      dl_mod[k] <= dl_mod[k-1];
    end
  end

  // S10: FACTOR AND SINR PRODUCTS
  wire [NW-1:0] r_num = dl_num[RECIP_LAT-1];
  wire r_mu_zero = dl_mu_zero[RECIP_LAT-1];
  wire r_den_zero = dl_den_zero[RECIP_LAT-1];

  reg [33:0] s10_fp;
  reg [42:0] s10_ph;
  reg [42:0] s10_pl;
  reg [3:0] s10_fe;
  reg [5:0] s10_de;
  reg s10_mu_zero;
  reg s10_num_zero;
  reg s10_den_zero;
  reg [2:0] s10_mod;

  always @(posedge clk) begin
    s10_fp       <= dl_kn[KN_LAT-1] * mu_y;
    s10_ph       <= r_num[49:25] * den_y;
    s10_pl       <= r_num[24:0] * den_y;
    s10_fe       <= mu_e[3:0];  // msb of a 16-bit value
    s10_de       <= den_e;
    s10_mu_zero  <= r_mu_zero;
    s10_num_zero <= (r_num == {NW{1'b0}});
    s10_den_zero <= r_den_zero;
    s10_mod      <= dl_mod[KN_LAT-1];
  end

  // S11: FACTOR AND FULL SINR PRODUCT
  /* verilator lint_off UNUSEDSIGNAL */
  wire [33:0] f_round = s10_fp + 34'h8000;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [16:0] s11_f;
  reg [3:0] s11_fe;
  reg [67:0] s11_np;
  reg [5:0] s11_de;
  reg s11_num_zero;
  reg s11_den_zero;
  reg [2:0] s11_mod;

  always @(posedge clk) begin
    s11_f        <= s10_mu_zero ? 17'd0 : f_round[32:16];
    s11_fe       <= s10_mu_zero ? 4'd0 : s10_fe;
    s11_np       <= {s10_ph, 25'd0} + {25'd0, s10_pl};
    s11_de       <= s10_de;
    s11_num_zero <= s10_num_zero;
    s11_den_zero <= s10_den_zero;
    s11_mod      <= s10_mod;
  end

  // S12: SINR, UQ20.12
  /* verilator lint_off UNUSEDSIGNAL */
  wire [68:0] np_round = {1'b0, s11_np} + ({68'd0, 1'b1} << (s11_de + 6'd4));
  wire [68:0] np_shift = np_round >> (s11_de + 6'd5);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] sinr_value = (|np_shift[68:32]) ? 32'hFFFF_FFFF : np_shift[31:0];

  reg  [31:0] s12_sinr;
  reg  [16:0] s12_f;
  reg  [ 3:0] s12_fe;
  reg  [ 2:0] s12_mod;

  always @(posedge clk) begin
    s12_sinr <= s11_num_zero ? 32'd0 : (s11_den_zero ? 32'hFFFF_FFFF : sinr_value);
    s12_f    <= s11_f;
    s12_fe   <= s11_fe;
    s12_mod  <= s11_mod;
  end

  // S13: NORMALIZED SINR
  function automatic [4:0] msb32;
    input [31:0] value;
    integer b;
    begin
      msb32 = 5'd0;
      for (b = 0; b < 32; b = b + 1) begin
        if (value[b]) msb32 = b[4:0];
      end
    end
  endfunction

  wire [4:0] sinr_e = msb32(s12_sinr);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [46:0] sinr_norm = {s12_sinr, 15'd0} >> sinr_e;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [15:0] s13_sh;
  reg [4:0] s13_e;
  reg s13_zero;
  reg [15:0] s13_cn;
  reg [2:0] s13_sn;
  reg [16:0] s13_f;
  reg [3:0] s13_fe;

  always @(posedge clk) begin
    s13_sh   <= sinr_norm[15:0];
    s13_e    <= sinr_e;
    s13_zero <= (s12_sinr == 32'd0);
    case (s12_mod)
      3'd2: begin
        s13_cn <= 16'd52429;
        s13_sn <= 3'd3;
      end
      3'd3: begin
        s13_cn <= 16'd49932;
        s13_sn <= 3'd5;
      end
      3'd4: begin
        s13_cn <= 16'd49345;
        s13_sn <= 3'd7;
      end
      default: begin
        s13_cn <= 16'd32768;
        s13_sn <= 3'd0;
      end
    endcase
    s13_f  <= s12_f;
    s13_fe <= s12_fe;
  end

  // S14: SCALE PRODUCT
  reg [31:0] s14_p;
  reg [4:0] s14_e;
  reg s14_zero;
  reg [2:0] s14_sn;
  reg [16:0] s14_f;
  reg [3:0] s14_fe;

  always @(posedge clk) begin
    s14_p    <= s13_sh * s13_cn;
    s14_e    <= s13_e;
    s14_zero <= s13_zero;
    s14_sn   <= s13_sn;
    s14_f    <= s13_f;
    s14_fe   <= s13_fe;
  end

  // S15: MULTIPLIER AND SHIFT BEFORE THE RANGE LIMIT
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] p_round16 = {1'b0, s14_p} + 33'h8000;
  wire [32:0] p_round15 = {1'b0, s14_p} + 33'h4000;
  /* verilator lint_on UNUSEDSIGNAL */
  wire p_high = s14_p[31];
  wire [16:0] m_raw = p_high ? p_round16[32:16] : p_round15[31:15];
  wire [6:0] z_raw = (p_high ? 7'd36 : 7'd37) + {4'd0, s14_sn} - {2'd0, s14_e};

  reg [16:0] s15_m;
  reg [6:0] s15_z;
  reg s15_zero;
  reg [16:0] s15_f;
  reg [3:0] s15_fe;

  always @(posedge clk) begin
    if (m_raw == 17'h10000) begin
      s15_m <= 17'h08000;
      s15_z <= z_raw - 7'd1;
    end else begin
      s15_m <= m_raw;
      s15_z <= z_raw;
    end
    s15_zero <= s14_zero;
    s15_f    <= s14_f;
    s15_fe   <= s14_fe;
  end

  // S16: RANGE LIMIT
  wire [ 6:0] z_excess = s15_z - 7'd31;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [17:0] m_limited = ({1'b0, s15_m} + ({17'd0, 1'b1} << (z_excess - 7'd1))) >> z_excess;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (s15_zero) begin
      res_llrm <= 16'd0;
      res_llrs <= 5'd31;
    end else if (s15_z > 7'd31) begin
      res_llrm <= m_limited[15:0];
      res_llrs <= 5'd31;
    end else begin
      res_llrm <= s15_m[15:0];
      res_llrs <= s15_z[4:0];
    end
    res_f <= s15_f;
    res_e <= s15_fe;
  end

endmodule
