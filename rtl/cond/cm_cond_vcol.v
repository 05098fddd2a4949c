// Virtual column quarters: group sums scaled, aligned to the column exponent and saturated.
module cm_cond_vcol #(
    parameter integer LAYERS   = 16,
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    clear,
    gm,
    gexp,
    factor,
    shift,
    res_exp,
    live,
    in_valid,
    in_group,
    in_qtr,
    in_dexp,
    sum_re,
    sum_raddr,
    sum_rdata,
    out_valid,
    out_group,
    out_qtr,
    out_data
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
  localparam integer U_W = 20;  // group sum per part
  localparam integer PV_W = 36;  // group sum times the scaled factor
  localparam integer PIPE = 5;  // read to the registered quarter

  input wire clk;
  input wire rst_n;
  input wire clear;

  // SLOT CONSTANTS
  input wire [15:0] gm;
  input wire [5:0] gexp;
  input wire [NA*16-1:0] factor;
  input wire [NA*C_W-1:0] shift;
  input wire [NA*4-1:0] res_exp;
  input wire [NA-1:0] live;

  // QUARTER REQUESTS
  input wire in_valid;
  input wire [3:0] in_group;
  input wire [1:0] in_qtr;
  input wire [7:0] in_dexp;

  // GROUP SUM STORE
  output wire sum_re;
  output wire [5:0] sum_raddr;
  input wire [Q*2*U_W-1:0] sum_rdata;

  // H~ QUARTERS, Q1.15
  output wire out_valid;
  output wire [3:0] out_group;
  output wire [1:0] out_qtr;
  output wire [DW-1:0] out_data;

  genvar g;
  integer i;

  reg [PIPE-1:0] pipe_v_q;
  reg [5:0] pipe_addr_q[0:PIPE-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_v_q <= {PIPE{1'b0}};
    end else if (clear) begin
      pipe_v_q <= {PIPE{1'b0}};
    end else begin
      pipe_v_q <= {pipe_v_q[PIPE-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    pipe_addr_q[0] <= {in_group, in_qtr};
    for (i = 1; i < PIPE; i = i + 1) begin
      pipe_addr_q[i] <= pipe_addr_q[i-1];
    end
  end

  assign sum_re    = in_valid;
  assign sum_raddr = {in_group, in_qtr};

  assign out_valid = pipe_v_q[PIPE-1];
  assign out_group = pipe_addr_q[PIPE-1][5:2];
  assign out_qtr   = pipe_addr_q[PIPE-1][1:0];

  generate
    for (g = 0; g < Q; g = g + 1) begin : g_lane
      wire [LANE_W-1:0] lane = g;
      wire [ANT_W-1:0] ant_index = {in_qtr, lane};
      wire [3:0] e = res_exp[ant_index*4+:4];
      wire signed [7:0] c = {{(8 - C_W) {shift[ant_index*C_W+C_W-1]}}, shift[ant_index*C_W+:C_W]};
      wire signed [7:0] xv = $signed({4'b0000, e}) + c + $signed({{2{gexp[5]}}, gexp}) + 8'sd16;

      // STAGE 1: SCALED WHITENING PRODUCT AND SHIFT
      reg [31:0] rgm1_q;
      reg signed [8:0] n1_q;
      reg live1_q;

      always @(posedge clk) begin
        rgm1_q  <= factor[ant_index*16+:16] * gm;
        n1_q    <= $signed({in_dexp[7], in_dexp}) - $signed({xv[7], xv}) - 9'sd15;
        live1_q <= live[ant_index];
      end

      // STAGE 2: GROUP SUM IN, SHIFT CLAMPED
      // Entries that meet the clamps are zero or dead, because dexp is at least every live Lv.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] rv_round = rgm1_q + 32'd32768;
      /* verilator lint_on UNUSEDSIGNAL */

      reg signed [U_W-1:0] u_i2_q;
      reg signed [U_W-1:0] u_q2_q;
      reg [15:0] rv2_q;
      reg signed [6:0] n2_q;
      reg live2_q;

      always @(posedge clk) begin
        u_i2_q  <= sum_rdata[(2*g)*U_W+:U_W];
        u_q2_q  <= sum_rdata[(2*g+1)*U_W+:U_W];
        rv2_q   <= rv_round[31:16];
        n2_q    <= (n1_q > 9'sd37) ? 7'sd37 : (n1_q < -9'sd15) ? -7'sd15 : n1_q[6:0];
        live2_q <= live1_q;
      end

      // STAGE 3: PRODUCT
      reg signed [PV_W-1:0] pv_i3_q;
      reg signed [PV_W-1:0] pv_q3_q;
      reg signed [6:0] n3_q;
      reg live3_q;

      always @(posedge clk) begin
        pv_i3_q <= u_i2_q * $signed({1'b0, rv2_q});
        pv_q3_q <= u_q2_q * $signed({1'b0, rv2_q});
        n3_q    <= n2_q;
        live3_q <= live2_q;
      end

      // STAGE 4: ROUNDING BIAS
      wire n_right = n3_q > 7'sd0;
      wire [5:0] n_pos = n3_q[5:0];
      wire [PV_W+1:0] bias = n_right ? ({{(PV_W + 1) {1'b0}}, 1'b1} << (n_pos - 6'd1)) : {(PV_W + 2) {1'b0}};

      reg signed [PV_W+1:0] biased_i4_q;
      reg signed [PV_W+1:0] biased_q4_q;
      reg right4_q;
      reg [5:0] amount4_q;
      reg live4_q;

      always @(posedge clk) begin
        biased_i4_q <= {{2{pv_i3_q[PV_W-1]}}, pv_i3_q} + $signed(bias);
        biased_q4_q <= {{2{pv_q3_q[PV_W-1]}}, pv_q3_q} + $signed(bias);
        right4_q    <= n_right;
        amount4_q   <= n_right ? n_pos : 6'd0 - n3_q[5:0];
        live4_q     <= live3_q;
      end

      // STAGE 5: SHIFT AND SATURATE
      localparam integer WIDE_W = PV_W + 2 + 15;
      localparam signed [WIDE_W-1:0] SAT_HI = 32767;
      localparam signed [WIDE_W-1:0] SAT_LO = -32767;

      function automatic [15:0] saturate(input signed [WIDE_W-1:0] value);
        begin
          if (value > SAT_HI) saturate = 16'sd32767;
          else if (value < SAT_LO) saturate = -16'sd32767;
          else saturate = value[15:0];
        end
      endfunction

      wire signed [WIDE_W-1:0] wide_i = {{15{biased_i4_q[PV_W+1]}}, biased_i4_q};
      wire signed [WIDE_W-1:0] wide_q = {{15{biased_q4_q[PV_W+1]}}, biased_q4_q};
      wire signed [WIDE_W-1:0] shifted_i = right4_q ? (wide_i >>> amount4_q) : (wide_i <<< amount4_q);
      wire signed [WIDE_W-1:0] shifted_q = right4_q ? (wide_q >>> amount4_q) : (wide_q <<< amount4_q);

      reg [31:0] q5_q;

      always @(posedge clk) begin
        q5_q <= live4_q ? {saturate(shifted_q), saturate(shifted_i)} : 32'd0;
      end

      assign out_data[32*g+:32] = q5_q;
    end
  endgenerate

endmodule
