// Scales one equalized symbol onto the odd-integer grid and finds its nearest point.
module cm_demap_grid (
    input  wire        clk,
    input  wire        enable,
    input  wire [31:0] in_x,         // I in [15:0], Q in [31:16], Q4.11
    input  wire [ 2:0] in_mod,
    input  wire        in_rot_odd,   // odd pi/2-BPSK rotation index
    output wire [19:0] out_u_i,
    output wire [19:0] out_u_q,
    output wire [ 3:0] out_level_i,
    output wire [ 3:0] out_level_q,
    output wire [25:0] out_dist,
    output wire [ 2:0] out_mod
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_demap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PROD_W = CM_DM_XR_W + 19;
  localparam integer COARSE_W = CM_DM_U_W - 12;

  // STAGE 1: DEROTATION AND SCALE SELECT
  reg signed  [CM_DM_XR_W-1:0] xr_i_s1;
  reg signed  [CM_DM_XR_W-1:0] xr_q_s1;
  reg         [          17:0] scale_s1;
  reg         [           2:0] mod_s1;

  wire signed [CM_DM_XR_W-1:0] x_i = {in_x[15], in_x[15:0]};
  wire signed [CM_DM_XR_W-1:0] x_q = {in_x[31], in_x[31:16]};
  wire                         rotate = (in_mod == CM_MOD_PI2BPSK) && in_rot_odd;

  always @(posedge clk) begin
    if (enable) begin
      xr_i_s1 <= rotate ? x_q : x_i;
      xr_q_s1 <= rotate ? -x_i : x_q;
      mod_s1  <= in_mod;
      case (in_mod)
        CM_MOD_QAM16:  scale_s1 <= CM_DM_K_NORM10;
        CM_MOD_QAM64:  scale_s1 <= CM_DM_K_NORM42;
        CM_MOD_QAM256: scale_s1 <= CM_DM_K_NORM170;
        default:       scale_s1 <= CM_DM_K_NORM2;
      endcase
    end
  end

  // STAGE 2: CONSTANT PRODUCT
  reg signed  [PROD_W-1:0] prod_i_s2;
  reg signed  [PROD_W-1:0] prod_q_s2;
  reg         [       2:0] mod_s2;

  wire signed [      18:0] scale_signed = {1'b0, scale_s1};

  always @(posedge clk) begin
    if (enable) begin
      prod_i_s2 <= xr_i_s1 * scale_signed;
      prod_q_s2 <= xr_q_s1 * scale_signed;
      mod_s2    <= mod_s1;
    end
  end

  // STAGE 3: ROUND HALF UP TO 2^-11
  reg signed [CM_DM_U_W-1:0] u_i_s3;
  reg signed [CM_DM_U_W-1:0] u_q_s3;
  reg        [          2:0] mod_s3;

  localparam [PROD_W-1:0] HALF_LSB = {
    {(PROD_W - CM_DM_K_FRAC) {1'b0}}, 1'b1, {(CM_DM_K_FRAC - 1) {1'b0}}
  };
  // The bounds leave the top bits as sign copies, and the low bits are rounded away.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] round_i = prod_i_s2 + $signed(HALF_LSB);
  wire signed [PROD_W-1:0] round_q = prod_q_s2 + $signed(HALF_LSB);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (enable) begin
      u_i_s3 <= round_i[CM_DM_K_FRAC+CM_DM_U_W-1:CM_DM_K_FRAC];
      u_q_s3 <= round_q[CM_DM_K_FRAC+CM_DM_U_W-1:CM_DM_K_FRAC];
      mod_s3 <= mod_s2;
    end
  end

  // STAGE 4: NEAREST LEVEL PER DIMENSION
  reg signed  [    CM_DM_U_W-1:0] u_i_s4;
  reg signed  [    CM_DM_U_W-1:0] u_q_s4;
  reg signed  [CM_DM_LEVEL_W-1:0] level_i_s4;
  reg signed  [CM_DM_LEVEL_W-1:0] level_q_s4;
  reg                             bpsk_neg_s4;
  reg         [              2:0] mod_s4;

  wire signed [      CM_DM_U_W:0] bpsk_sum = u_i_s3 + u_q_s3;

  // Only the bits above the level cell size decide the level.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [CM_DM_LEVEL_W-1:0] nearest_level;
    input signed [CM_DM_U_W-1:0] coord;
    input [2:0] modulation;
    reg signed [COARSE_W-1:0] coarse;
    reg signed [COARSE_W-1:0] top;
    begin
      coarse = $signed(coord[CM_DM_U_W-1:12]);
      case (modulation)
        CM_MOD_QAM16:  top = 8'sd1;
        CM_MOD_QAM64:  top = 8'sd3;
        CM_MOD_QAM256: top = 8'sd7;
        default:       top = 8'sd0;
      endcase
      if (coarse > top) begin
        coarse = top;
      end else if (coarse < -top - 8'sd1) begin
        coarse = -top - 8'sd1;
      end
      nearest_level = coarse[CM_DM_LEVEL_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (enable) begin
      u_i_s4      <= u_i_s3;
      u_q_s4      <= u_q_s3;
      level_i_s4  <= nearest_level(u_i_s3, mod_s3);
      level_q_s4  <= nearest_level(u_q_s3, mod_s3);
      bpsk_neg_s4 <= bpsk_sum[CM_DM_U_W];
      mod_s4      <= mod_s3;
    end
  end

  // STAGE 5: DECISION ERROR
  reg signed  [    CM_DM_U_W-1:0] u_i_s5;
  reg signed  [    CM_DM_U_W-1:0] u_q_s5;
  reg signed  [CM_DM_LEVEL_W-1:0] level_i_s5;
  reg signed  [CM_DM_LEVEL_W-1:0] level_q_s5;
  reg signed  [    CM_DM_E_W-1:0] err_i_s5;
  reg signed  [    CM_DM_E_W-1:0] err_q_s5;
  reg         [              2:0] mod_s5;

  wire                            is_bpsk = (mod_s4 == CM_MOD_PI2BPSK);
  wire signed [CM_DM_LEVEL_W-1:0] bpsk_level = bpsk_neg_s4 ? -4'sd1 : 4'sd0;
  wire signed [CM_DM_LEVEL_W-1:0] level_i = is_bpsk ? bpsk_level : level_i_s4;
  wire signed [CM_DM_LEVEL_W-1:0] level_q = is_bpsk ? bpsk_level : level_q_s4;

  localparam signed [CM_DM_U_W+1:0] ERR_HI = CM_DM_E_CLIP[CM_DM_U_W+1:0];
  localparam signed [CM_DM_U_W+1:0] ERR_LO = -ERR_HI;

  function automatic [CM_DM_E_W-1:0] clipped_error;
    input signed [CM_DM_U_W-1:0] coord;
    input signed [CM_DM_LEVEL_W-1:0] level;
    reg signed [CM_DM_U_W+1:0] point;
    reg signed [CM_DM_U_W+1:0] diff;
    begin
      point = {{(CM_DM_U_W - 14) {level[CM_DM_LEVEL_W-1]}}, level, 1'b1, 11'd0};
      diff  = {{2{coord[CM_DM_U_W-1]}}, coord} - point;
      if (diff > ERR_HI) begin
        diff = ERR_HI;
      end else if (diff < ERR_LO) begin
        diff = ERR_LO;
      end
      clipped_error = diff[CM_DM_E_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    if (enable) begin
      u_i_s5     <= u_i_s4;
      u_q_s5     <= u_q_s4;
      level_i_s5 <= level_i;
      level_q_s5 <= level_q;
      err_i_s5   <= clipped_error(u_i_s4, level_i);
      err_q_s5   <= clipped_error(u_q_s4, level_q);
      mod_s5     <= mod_s4;
    end
  end

  // STAGE 6: SQUARES
  reg signed  [    CM_DM_U_W-1:0] u_i_s6;
  reg signed  [    CM_DM_U_W-1:0] u_q_s6;
  reg signed  [CM_DM_LEVEL_W-1:0] level_i_s6;
  reg signed  [CM_DM_LEVEL_W-1:0] level_q_s6;
  reg         [ CM_DM_DIST_W-2:0] sq_i_s6;
  reg         [ CM_DM_DIST_W-2:0] sq_q_s6;
  reg         [              2:0] mod_s6;

  // A clipped error squares to at most 2^24, so the top bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  2*CM_DM_E_W-1:0] square_i = err_i_s5 * err_i_s5;
  wire signed [  2*CM_DM_E_W-1:0] square_q = err_q_s5 * err_q_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (enable) begin
      u_i_s6     <= u_i_s5;
      u_q_s6     <= u_q_s5;
      level_i_s6 <= level_i_s5;
      level_q_s6 <= level_q_s5;
      sq_i_s6    <= square_i[CM_DM_DIST_W-2:0];
      sq_q_s6    <= square_q[CM_DM_DIST_W-2:0];
      mod_s6     <= mod_s5;
    end
  end

  // STAGE 7: DISTANCE
  reg signed [    CM_DM_U_W-1:0] u_i_s7;
  reg signed [    CM_DM_U_W-1:0] u_q_s7;
  reg signed [CM_DM_LEVEL_W-1:0] level_i_s7;
  reg signed [CM_DM_LEVEL_W-1:0] level_q_s7;
  reg        [ CM_DM_DIST_W-1:0] dist_s7;
  reg        [              2:0] mod_s7;

  always @(posedge clk) begin
    if (enable) begin
      u_i_s7     <= u_i_s6;
      u_q_s7     <= u_q_s6;
      level_i_s7 <= level_i_s6;
      level_q_s7 <= level_q_s6;
      dist_s7    <= {1'b0, sq_i_s6} + {1'b0, sq_q_s6};
      mod_s7     <= mod_s6;
    end
  end

  assign out_u_i     = u_i_s7;
  assign out_u_q     = u_q_s7;
  assign out_level_i = level_i_s7;
  assign out_level_q = level_q_s7;
  assign out_dist    = dist_s7;
  assign out_mod     = mod_s7;

endmodule
