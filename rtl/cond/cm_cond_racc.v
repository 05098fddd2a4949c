// Residual intake: group sums, whitened residual power and virtual column exponents.
module cm_cond_racc #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    clear,
    start,
    kv,
    gm,
    gexp,
    factor,
    shift,
    res_exp,
    live,
    in_valid,
    in_data,
    sum_re,
    sum_raddr,
    sum_rdata,
    sum_we,
    sum_waddr,
    sum_wdata,
    done,
    sres,
    vexp_flat,
    vlive
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_cond.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NA = ANTENNAS;
  localparam integer Q = ANTENNAS / 4;
  localparam integer ANT_W = $clog2(ANTENNAS);
  localparam integer LANE_W = ANT_W - 2;
  localparam integer DW = 8 * ANTENNAS;
  localparam integer C_W = CM_COND_C_W;
  localparam integer GROUPS = 12;
  localparam integer U_W = 20;  // group sum per part
  localparam integer PV_W = 36;  // group sum times the scaled factor
  localparam integer W2_W = CM_COND_W2_W;
  localparam integer PARTS = CM_COND_PARTS;
  localparam integer PART_W = (W2_W + PARTS - 1) / PARTS;
  localparam integer BP_W = PART_W + $clog2(Q);  // part of the power of one beat
  localparam integer SP_W = PART_W + $clog2(12 * NA);  // part of Sres, 12 NA terms
  localparam integer TREE = $clog2(Q);
  localparam integer PIPE = 6 + TREE;  // beat in to the power update
  localparam integer KEEP_MIN = CM_COND_DEXP_MIN - CM_COND_Q_FRAC;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // SLOT CONSTANTS
  // Each beat takes them as it enters, except the live mask, which must hold until done
  input wire start;
  input wire [3:0] kv;
  input wire [15:0] gm;
  input wire [5:0] gexp;
  input wire [NA*16-1:0] factor;
  input wire [NA*C_W-1:0] shift;
  input wire [NA*4-1:0] res_exp;
  input wire [NA-1:0] live;

  // RESIDUAL BEATS, RE MAJOR
  input wire in_valid;
  input wire [DW-1:0] in_data;

  // GROUP SUM STORE, ONE WORD PER GROUP AND ANTENNA QUARTER
  output wire sum_re;
  output wire [5:0] sum_raddr;
  input wire [Q*2*U_W-1:0] sum_rdata;
  output wire sum_we;
  output wire [5:0] sum_waddr;
  output wire [Q*2*U_W-1:0] sum_wdata;

  // RESULTS
  output wire done;
  output wire [PARTS*SP_W-1:0] sres;  // residual power, Q.16, part p weighs 2^(p PART_W)
  output wire [GROUPS*8-1:0] vexp_flat;
  output wire vlive;  // some virtual column keeps a nonzero entry

  genvar g;
  integer i;

  // BEAT POSITION
  reg [1:0] qtr_q;
  reg [3:0] re_q;
  reg [3:0] group_q;
  reg [PIPE-1:0] pipe_v_q;
  reg [PIPE-1:0] pipe_last_q;
  reg done_q;

  wire [3:0] kv_last = kv - 4'd1;
  wire [3:0] final_re = 4'd12 - kv;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qtr_q       <= 2'd0;
      re_q        <= 4'd0;
      group_q     <= 4'd0;
      pipe_v_q    <= {PIPE{1'b0}};
      pipe_last_q <= {PIPE{1'b0}};
      done_q      <= 1'b0;
    end else if (clear || start) begin
      qtr_q       <= 2'd0;
      re_q        <= 4'd0;
      group_q     <= 4'd0;
      pipe_v_q    <= {PIPE{1'b0}};
      pipe_last_q <= {PIPE{1'b0}};
      done_q      <= 1'b0;
    end else begin
      pipe_v_q <= {pipe_v_q[PIPE-2:0], in_valid};
      pipe_last_q <= {pipe_last_q[PIPE-2:0], in_valid && (re_q == 4'd11) && (qtr_q == 2'd3)};
      done_q <= pipe_last_q[PIPE-1];
      if (in_valid) begin
        qtr_q <= qtr_q + 2'd1;
        if (qtr_q == 2'd3) begin
          re_q    <= re_q + 4'd1;
          group_q <= (group_q == kv_last) ? 4'd0 : group_q + 4'd1;
        end
      end
    end
  end

  assign done = done_q;

  // STAGE 0: READ FOR ACCUMULATION
  // The same word comes back at least four beats later, after its write at stage 2.
  assign sum_re    = in_valid && (re_q >= kv);
  assign sum_raddr = {group_q, qtr_q};

  reg [1:0] qtr1_q;
  reg [3:0] group1_q;
  reg first1_q;
  reg last1_q;
  reg [1:0] qtr2_q;
  reg [3:0] group2_q;
  reg last2_q;
  reg [3:0] group3_q;
  reg last3_q;
  reg [3:0] group4_q;
  reg last4_q;
  reg [1:0] qtr3_q;
  reg [1:0] qtr4_q;
  reg [3:0] group5_q;

  always @(posedge clk) begin
    qtr1_q   <= qtr_q;
    group1_q <= group_q;
    first1_q <= re_q < kv;
    last1_q  <= re_q >= final_re;
    qtr2_q   <= qtr1_q;
    group2_q <= group1_q;
    last2_q  <= last1_q;
    group3_q <= group2_q;
    last3_q  <= last2_q;
    group4_q <= group3_q;
    last4_q  <= last3_q;
    qtr3_q   <= qtr2_q;
    qtr4_q   <= qtr3_q;
    group5_q <= group4_q;
  end

  wire [Q*2*U_W-1:0] lane_sum;
  wire [Q*8-1:0] lane_length;
  wire [Q-1:0] lane_elig;
  wire [Q-1:0] lane_keep;
  wire [Q*W2_W-1:0] lane_power;

  generate
    for (g = 0; g < Q; g = g + 1) begin : g_lane
      wire [LANE_W-1:0] lane = g;
      wire [ANT_W-1:0] ant_index = {qtr_q, lane};
      wire [3:0] e = res_exp[ant_index*4+:4];
      wire [15:0] r = factor[ant_index*16+:16];
      wire signed [7:0] c = {{(8 - C_W) {shift[ant_index*C_W+C_W-1]}}, shift[ant_index*C_W+:C_W]};
      wire signed [7:0] x = $signed({4'b0000, e}) + c;

      // STAGE 1: INPUTS AND SCALED WHITENING PRODUCT
      reg [31:0] m1_q;
      reg [31:0] rgm1_q;
      reg signed [7:0] xv1_q;
      reg [15:0] r1_q;
      reg [7:0] n1_q;

      always @(posedge clk) begin
        m1_q   <= in_data[32*g+:32];
        rgm1_q <= r * gm;
        xv1_q  <= x + {{2{gexp[5]}}, gexp} + 8'sd16;
        r1_q   <= r;
        n1_q   <= 8'sd0 - (x + 8'sd8);
      end

      // STAGE 2: GROUP SUM AND SCALED FACTOR
      wire signed [U_W-1:0] old_i = first1_q ? {U_W{1'b0}} : sum_rdata[(2*g)*U_W+:U_W];
      wire signed [U_W-1:0] old_q = first1_q ? {U_W{1'b0}} : sum_rdata[(2*g+1)*U_W+:U_W];
      wire signed [U_W-1:0] m_i = {{(U_W - 16) {m1_q[15]}}, m1_q[15:0]};
      wire signed [U_W-1:0] m_q = {{(U_W - 16) {m1_q[31]}}, m1_q[31:16]};
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] rv_round = rgm1_q + 32'd32768;
      /* verilator lint_on UNUSEDSIGNAL */

      reg signed [U_W-1:0] sum_i2_q;
      reg signed [U_W-1:0] sum_q2_q;
      reg [15:0] rv2_q;
      reg signed [7:0] xv2_q;

      always @(posedge clk) begin
        sum_i2_q <= old_i + m_i;
        sum_q2_q <= old_q + m_q;
        rv2_q    <= rv_round[31:16];
        xv2_q    <= xv1_q;
      end

      assign lane_sum[(2*g)*U_W+:U_W]   = sum_i2_q;
      assign lane_sum[(2*g+1)*U_W+:U_W] = sum_q2_q;

      // STAGE 3: VIRTUAL PRODUCT
      reg signed [PV_W-1:0] pv_i3_q;
      reg signed [PV_W-1:0] pv_q3_q;
      reg signed [7:0] xv3_q;

      always @(posedge clk) begin
        pv_i3_q <= sum_i2_q * $signed({1'b0, rv2_q});
        pv_q3_q <= sum_q2_q * $signed({1'b0, rv2_q});
        xv3_q   <= xv2_q;
      end

      // STAGE 4: LARGER MAGNITUDE
      wire [PV_W-1:0] mag_i = pv_i3_q[PV_W-1] ? -pv_i3_q : pv_i3_q;
      wire [PV_W-1:0] mag_q = pv_q3_q[PV_W-1] ? -pv_q3_q : pv_q3_q;

      // The one's complement of a negative part gives the length that decides its rounding
      wire [PV_W-2:0] ones_i = pv_i3_q[PV_W-2:0] ^ {(PV_W - 1) {pv_i3_q[PV_W-1]}};
      wire [PV_W-2:0] ones_q = pv_q3_q[PV_W-2:0] ^ {(PV_W - 1) {pv_q3_q[PV_W-1]}};

      reg [PV_W-2:0] mag4_q;
      reg [PV_W-2:0] ones4_q;
      reg signed [7:0] xv4_q;

      always @(posedge clk) begin
        mag4_q  <= (mag_i > mag_q) ? mag_i[PV_W-2:0] : mag_q[PV_W-2:0];
        ones4_q <= ones_i | ones_q;
        xv4_q   <= xv3_q;
      end

      // STAGE 5: MAGNITUDE EXPONENT
      function automatic [7:0] bit_length(input [PV_W-2:0] value);
        integer b;
        begin
          bit_length = 8'd0;
          for (b = 0; b < PV_W - 1; b = b + 1) begin
            if (value[b]) bit_length = b[7:0] + 8'd1;
          end
        end
      endfunction

      // An entry survives its column's alignment when a part rounds to a nonzero value at the
      // smallest column exponent. A larger exponent belongs to a column that is nonzero anyway.
      wire elig4 = last4_q && (mag4_q != {(PV_W - 1) {1'b0}}) && live[{qtr4_q, lane}];
      wire signed [7:0] round_length = $signed(bit_length(ones4_q)) + xv4_q;
      wire signed [7:0] keep_min = KEEP_MIN[7:0];

      reg signed [7:0] length5_q;
      reg elig5_q;
      reg keep5_q;

      always @(posedge clk) begin
        length5_q <= $signed(bit_length(mag4_q)) + xv4_q;
        elig5_q   <= elig4;
        keep5_q   <= elig4 && (round_length >= keep_min);
      end

      assign lane_length[g*8+:8] = length5_q;
      assign lane_elig[g] = elig5_q;
      assign lane_keep[g] = keep5_q;

      // STAGES 2 TO 4: ENERGY MANTISSAS OF THE WHITENED RESIDUAL
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] v;
      wire [ 5:0] v_blen;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [31:0] e_pair;
      wire [ 4:0] e_shift;

      cm_cond_scale #(
          .LEFT_MAX(CM_COND_V_SHIFT),
          .ENERGY  (1)
      ) u_scale (
          .clk     (clk),
          .adv     (1'b1),
          .in_m    (m1_q),
          .in_r    (r1_q),
          .in_n    (n1_q),
          .in_keep (1'b1),
          .out_s   (v),
          .out_blen(v_blen),
          .out_e   (e_pair),
          .out_f   (e_shift)
      );

      // STAGES 5 AND 6: SQUARES AND LIVE POWER
      reg [29:0] sq_i5_q;
      reg [29:0] sq_q5_q;
      reg [4:0] f5_q;
      reg live5_q;
      reg [W2_W-1:0] power6_q;

      wire [W2_W-1:0] sq_sum5 = {{(W2_W - 31) {1'b0}}, {1'b0, sq_i5_q} + {1'b0, sq_q5_q}};

      always @(posedge clk) begin
        sq_i5_q  <= $signed(e_pair[15:0]) * $signed(e_pair[15:0]);
        sq_q5_q  <= $signed(e_pair[31:16]) * $signed(e_pair[31:16]);
        f5_q     <= e_shift;
        live5_q  <= live[{qtr4_q, lane}];
        power6_q <= live5_q ? (sq_sum5 << {f5_q, 1'b0}) : {W2_W{1'b0}};
      end

      assign lane_power[g*W2_W+:W2_W] = power6_q;
    end
  endgenerate

  // STAGE 2: WRITE BACK
  assign sum_we    = pipe_v_q[1];
  assign sum_waddr = {group2_q, qtr2_q};
  assign sum_wdata = lane_sum;

  // STAGE 6: COLUMN EXPONENTS
  reg signed [7:0] beat_max;
  reg beat_any;

  always @(*) begin
    beat_max = -8'sd128;
    beat_any = 1'b0;
    for (i = 0; i < Q; i = i + 1) begin
      if (lane_elig[i] && ($signed(lane_length[i*8+:8]) > beat_max)) begin
        beat_max = lane_length[i*8+:8];
      end
      beat_any = beat_any | lane_elig[i];
    end
  end

  // Sixteen entries, so that every group index reads inside the array
  reg signed [7:0] colmax_q[0:15];
  /* verilator lint_off UNUSEDSIGNAL */
  reg [15:0] colany_q;  // groups 12 to 15 never occur
  /* verilator lint_on UNUSEDSIGNAL */
  reg vlive_q;

  always @(posedge clk) begin
    if (start) begin
      for (i = 0; i < 16; i = i + 1) begin
        colmax_q[i] <= -8'sd128;
      end
      colany_q <= 16'd0;
      vlive_q  <= 1'b0;
    end else if (pipe_v_q[4] && beat_any) begin
      if (beat_max > colmax_q[group5_q]) begin
        colmax_q[group5_q] <= beat_max;
      end
      colany_q[group5_q] <= 1'b1;
      vlive_q <= vlive_q || (lane_keep != {Q{1'b0}});
    end
  end

  assign vlive = vlive_q;

  // A column without a live nonzero entry gets exponent zero, unlike a layer column
  wire signed [7:0] dexp_min = CM_COND_DEXP_MIN[7:0];

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_vexp
      assign vexp_flat[g*8+:8] = !colany_q[g] ? 8'sd0 :
          (colmax_q[g] < dexp_min) ? dexp_min : colmax_q[g];
    end
  endgenerate

  // RESIDUAL POWER
  wire [PARTS*BP_W-1:0] beat_power;

  cm_cond_psum #(
      .COUNT(Q),
      .IN_W (W2_W),
      .PARTS(PARTS)
  ) u_power (
      .clk     (clk),
      .adv     (1'b1),
      .in_terms(lane_power),
      .out_sums(beat_power)
  );

  reg [PARTS*SP_W-1:0] sres_q;

  generate
    for (g = 0; g < PARTS; g = g + 1) begin : g_sres
      always @(posedge clk) begin
        if (start) begin
          sres_q[g*SP_W+:SP_W] <= {SP_W{1'b0}};
        end else if (pipe_v_q[PIPE-1]) begin
          sres_q[g*SP_W+:SP_W] <= sres_q[g*SP_W+:SP_W] +
              {{(SP_W - BP_W) {1'b0}}, beat_power[g*BP_W+:BP_W]};
        end
      end
    end
  endgenerate

  assign sres = sres_q;

endmodule
