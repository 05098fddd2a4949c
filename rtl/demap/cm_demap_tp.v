// Demapper of the DFT-s-OFDM chunk stream, eight REs per cycle.
module cm_demap_tp (
    input  wire         clk,
    input  wire         rst_in_n,
    input  wire         ctl_clear,
    input  wire [ 15:0] ctl_cfg_evm_thresh,
    input  wire         tpd_x_valid,
    output wire         tpd_x_ready,
    input  wire [  1:0] tpd_x_kind,
    input  wire [ 63:0] tpd_x_chk,
    input  wire [255:0] tpd_x_data,
    output wire         dt_llr_valid,
    input  wire         dt_llr_ready,
    output wire [  1:0] dt_llr_kind,
    output wire [ 63:0] dt_llr_chk,
    output wire [511:0] dt_llr_data,
    output wire [ 15:0] dt_llr_sat,
    output wire [ 15:0] dt_llr_zero,
    output wire [  7:0] dt_llr_flags
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_demap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // RESET STAGE
  wire rst_n;

  cm_rst_stage u_rst_stage (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_n)
  );

  localparam integer LANES = CM_TP_LANES;
  localparam integer DEPTH = CM_DM_GRID_LAT - 1 + CM_DM_LLR_LAT;
  localparam integer DIST_STAGE = CM_DM_GRID_LAT - 1;  // token index of the grid outputs
  localparam integer RE_W = 13;
  localparam integer COUNT_W = 16;
  localparam integer OUT_W = 2 + CM_CHK_W + 64 * LANES + 2 * COUNT_W + 8;
  localparam integer RHS_W = 29;
  localparam integer CMP_W = 64;

  // OUTPUT SKID AND ADVANCE
  wire             advance;
  reg              out_push;
  reg  [OUT_W-1:0] out_item;
  wire [OUT_W-1:0] skid_item;

  cm_skid #(
      .WIDTH(OUT_W)
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (out_push),
      .in_ready (advance),
      .in_data  (out_item),
      .out_valid(dt_llr_valid),
      .out_ready(dt_llr_ready),
      .out_data (skid_item)
  );

  assign {dt_llr_kind, dt_llr_chk, dt_llr_data, dt_llr_sat, dt_llr_zero, dt_llr_flags} = skid_item;

  // CHUNK TRACKING
  reg  [CM_CHK_W-1:0] chunk_q;
  reg  [    RE_W-1:0] re_left_q;
  reg                 side_pending_q;

  wire                in_head = tpd_x_valid && (tpd_x_kind == CM_KIND_HEAD);
  wire                in_data = tpd_x_valid && (tpd_x_kind == CM_KIND_DATA);
  wire                accept = tpd_x_valid && tpd_x_ready;
  wire [         8:0] head_prbs = tpd_x_chk[CM_CHK_NPRB_LO+:9];
  wire [    RE_W-1:0] head_res = {head_prbs, 3'b000} + {1'b0, head_prbs, 2'b00};
  wire                last_data = (re_left_q <= LANES[RE_W-1:0]);
  wire [   LANES-1:0] lane_live;

  // A side item takes the slot after the chunk's last data item, so input waits one cycle.
  // Ready also stays low in reset and in the clear cycle.
  reg                 alive_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign tpd_x_ready = alive_q && !ctl_clear && advance && !side_pending_q;

  genvar r;
  generate
    for (r = 0; r < LANES; r = r + 1) begin : g_live
      assign lane_live[r] = (re_left_q > r[RE_W-1:0]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_q        <= {CM_CHK_W{1'b0}};
      re_left_q      <= {RE_W{1'b0}};
      side_pending_q <= 1'b0;
    end else if (ctl_clear) begin
      chunk_q        <= {CM_CHK_W{1'b0}};
      re_left_q      <= {RE_W{1'b0}};
      side_pending_q <= 1'b0;
    end else if (advance) begin
      if (side_pending_q) begin
        side_pending_q <= 1'b0;
      end else if (accept && in_head) begin
        chunk_q        <= tpd_x_chk;
        re_left_q      <= head_res;
        side_pending_q <= (head_prbs == 9'd0);
      end else if (accept && in_data) begin
        re_left_q      <= last_data ? {RE_W{1'b0}} : re_left_q - LANES[RE_W-1:0];
        side_pending_q <= last_data;
      end
    end
  end

  // CHUNK FIELDS
  wire [2:0] chunk_mod = chunk_q[CM_CHK_MOD_LO+:3];

  // TOKEN PIPELINE
  reg [DEPTH:0] tok_valid_q;
  reg [1:0] tok_kind_q[0:DEPTH];
  reg [CM_CHK_W-1:0] tok_chk_q[0:DEPTH];
  reg [LANES-1:0] tok_live_q[0:DEPTH];

  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid_q <= {(DEPTH + 1) {1'b0}};
    end else if (ctl_clear) begin
      tok_valid_q <= {(DEPTH + 1) {1'b0}};
    end else if (advance) begin
      tok_valid_q <= {
        tok_valid_q[DEPTH-1:0], (accept && !(tpd_x_kind == CM_KIND_EXP)) || side_pending_q
      };
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      tok_kind_q[0] <= side_pending_q ? CM_KIND_EXP : tpd_x_kind;
      tok_chk_q[0]  <= (accept && in_head) ? tpd_x_chk : chunk_q;
      tok_live_q[0] <= (accept && in_data) ? lane_live : {LANES{1'b0}};
      for (s = 1; s <= DEPTH; s = s + 1) begin
        tok_kind_q[s] <= tok_kind_q[s-1];
        tok_chk_q[s]  <= tok_chk_q[s-1];
        tok_live_q[s] <= tok_live_q[s-1];
      end
    end
  end

  // LANES
  wire [CM_DM_DIST_W-1:0] lane_dist[0:LANES-1];
  wire [63:0] lane_llr[0:LANES-1];
  wire [3:0] lane_sat[0:LANES-1];
  wire [3:0] lane_zero[0:LANES-1];

  wire [CM_CHK_W-1:0] mid_chk = tok_chk_q[DIST_STAGE];
  wire mid_erased = mid_chk[CM_CHK_FLAGS_LO+1];
  wire mid_burst = mid_chk[CM_CHK_FLAGS_LO];

  generate
    for (r = 0; r < LANES; r = r + 1) begin : g_lane
      wire [19:0] u_i;
      wire [19:0] u_q;
      wire [ 3:0] level_i;
      wire [ 3:0] level_q;
      wire [ 2:0] grid_mod;

      cm_demap_grid u_grid (
          .clk        (clk),
          .enable     (advance),
          .in_x       (tpd_x_data[32*r+:32]),
          .in_mod     (chunk_mod),
          .in_rot_odd (r % 2 == 1),
          .out_u_i    (u_i),
          .out_u_q    (u_q),
          .out_level_i(level_i),
          .out_level_q(level_q),
          .out_dist   (lane_dist[r]),
          .out_mod    (grid_mod)
      );

      cm_demap_llr u_llr (
          .clk           (clk),
          .enable        (advance),
          .in_u_i        (u_i),
          .in_u_q        (u_q),
          .in_level_i    (level_i),
          .in_level_q    (level_q),
          .in_mod        (grid_mod),
          .in_mult       (mid_chk[CM_CHK_LLRM_LO+:16]),
          .in_shift      (mid_chk[CM_CHK_LLRS_LO+:5]),
          .in_deweight   (mid_burst),
          .in_zero       (mid_erased),
          .in_live       (tok_valid_q[DIST_STAGE] && tok_live_q[DIST_STAGE][r]),
          .out_llr       (lane_llr[r]),
          .out_sat_count (lane_sat[r]),
          .out_zero_count(lane_zero[r])
      );
    end
  endgenerate

  // DISTANCE SUM OF THE CHUNK
  reg [CM_DM_TSUM_W-1:0] dist_sum_q;
  reg [CM_DM_TSUM_W-1:0] item_dist;

  integer l;

  always @(*) begin
    item_dist = {CM_DM_TSUM_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      if (tok_live_q[DIST_STAGE][l]) begin
        item_dist = item_dist + {{(CM_DM_TSUM_W - CM_DM_DIST_W) {1'b0}}, lane_dist[l]};
      end
    end
  end

  wire mid_valid = tok_valid_q[DIST_STAGE];
  wire mid_side = mid_valid && (tok_kind_q[DIST_STAGE] == CM_KIND_EXP);
  wire mid_data = mid_valid && (tok_kind_q[DIST_STAGE] == CM_KIND_DATA);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_sum_q <= {CM_DM_TSUM_W{1'b0}};
    end else if (ctl_clear) begin
      dist_sum_q <= {CM_DM_TSUM_W{1'b0}};
    end else if (advance) begin
      if (mid_side) begin
        dist_sum_q <= {CM_DM_TSUM_W{1'b0}};
      end else if (mid_data) begin
        dist_sum_q <= dist_sum_q + item_dist;
      end
    end
  end

  // DISTANCE CHECK, TWO STAGES BEHIND THE SIDE TOKEN
  // The threshold register is copied on entry, so that its product starts from a register.
  reg [15:0] evm_thresh_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evm_thresh_q <= 16'd0;
    end else begin
      evm_thresh_q <= ctl_cfg_evm_thresh;
    end
  end

  reg [CMP_W-1:0] dist_prod_q;
  reg [RHS_W-1:0] dist_rhs_q;
  reg [4:0] dist_shift_q;
  reg dist_live_q;
  reg dist_flag_q;

  wire [12:0] mid_res = {1'b0, mid_chk[CM_CHK_NPRB_LO+:9], 3'b000} + {2'd0, mid_chk[CM_CHK_NPRB_LO+:9], 2'b00};
  wire [CMP_W-1:0] rhs_shifted = {{(CMP_W - RHS_W) {1'b0}}, dist_rhs_q} << ({1'b0, dist_shift_q} + 6'd1);

  always @(posedge clk) begin
    if (advance) begin
      dist_prod_q  <= {{(CMP_W - CM_DM_TSUM_W) {1'b0}}, dist_sum_q} * {{(CMP_W - 16) {1'b0}}, mid_chk[CM_CHK_LLRM_LO+:16]};
      dist_rhs_q <= {16'd0, mid_res} * {13'd0, evm_thresh_q};
      dist_shift_q <= mid_chk[CM_CHK_LLRS_LO+:5];
      dist_live_q <= !mid_erased;
      dist_flag_q <= dist_live_q && (dist_prod_q > rhs_shifted);
    end
  end

  // COUNTS AND OUTPUT
  reg [COUNT_W-1:0] sat_q;
  reg [COUNT_W-1:0] zero_q;
  reg [COUNT_W-1:0] item_sat;
  reg [COUNT_W-1:0] item_zero;
  reg [511:0] item_llr;
  reg dist_flag_end_q;

  always @(*) begin
    item_sat  = {COUNT_W{1'b0}};
    item_zero = {COUNT_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      item_sat           = item_sat + {{(COUNT_W - 4) {1'b0}}, lane_sat[l]};
      item_zero          = item_zero + {{(COUNT_W - 4) {1'b0}}, lane_zero[l]};
      item_llr[64*l+:64] = lane_llr[l];
    end
  end

  wire end_valid = tok_valid_q[DEPTH];
  wire [1:0] end_kind = tok_kind_q[DEPTH];
  wire [CM_CHK_W-1:0] end_chk = tok_chk_q[DEPTH];
  wire [2:0] end_chunk_flags = end_chk[CM_CHK_FLAGS_LO+:3];
  wire [7:0] end_flags;

  assign end_flags[CM_FL_POWER_BURST] = end_chunk_flags[0];
  assign end_flags[CM_FL_ERASED] = end_chunk_flags[1];
  assign end_flags[CM_FL_DIST_BURST] = dist_flag_end_q;
  assign end_flags[CM_FL_ABORTED] = end_chunk_flags[2];
  assign end_flags[7:4] = 4'd0;

  // The flag leaves the check two stages after the side token, so hold it to the end.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_flag_end_q <= 1'b0;
      sat_q           <= {COUNT_W{1'b0}};
      zero_q          <= {COUNT_W{1'b0}};
    end else if (ctl_clear) begin
      dist_flag_end_q <= 1'b0;
      sat_q           <= {COUNT_W{1'b0}};
      zero_q          <= {COUNT_W{1'b0}};
    end else if (advance) begin
      if (tok_valid_q[DIST_STAGE+2] && (tok_kind_q[DIST_STAGE+2] == CM_KIND_EXP)) begin
        dist_flag_end_q <= dist_flag_q;
      end
      if (end_valid && (end_kind == CM_KIND_EXP)) begin
        sat_q  <= {COUNT_W{1'b0}};
        zero_q <= {COUNT_W{1'b0}};
      end else if (end_valid && (end_kind == CM_KIND_DATA)) begin
        sat_q  <= sat_q + item_sat;
        zero_q <= zero_q + item_zero;
      end
    end
  end

  always @(*) begin
    out_push = end_valid;
    out_item = {end_kind, end_chk, item_llr, sat_q, zero_q, end_flags};
    if (end_kind == CM_KIND_DATA) begin
      out_item = {end_kind, end_chk, item_llr, {COUNT_W{1'b0}}, {COUNT_W{1'b0}}, 8'd0};
    end else if (end_kind == CM_KIND_HEAD) begin
      out_item = {end_kind, end_chk, 512'd0, {COUNT_W{1'b0}}, {COUNT_W{1'b0}}, 8'd0};
    end
  end

endmodule
