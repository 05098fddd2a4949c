// Deprecoder output: puts eight transformed REs in time order and scales them by the chunk factor.
module cm_tpd_out (
    clk,
    rst_in_n,
    ctl_clear,
    ro_valid,
    ro_head,
    ro_half,
    ro_lane,
    ro_swap,
    ro_rot,
    ro_f,
    ro_e,
    ro_chk,
    lane_data,
    out_room,
    out_idle,
    tpd_x_valid,
    tpd_x_ready,
    tpd_x_kind,
    tpd_x_chk,
    tpd_x_data
);

  // Shared constant files: most of their names are not used by this module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tpd.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NJ = CM_TPD_LANES;
  localparam integer NB = CM_TPD_BANKS;
  localparam integer ZW = CM_TPD_Z_W;
  localparam integer LANES = CM_TP_LANES;
  localparam integer ITEM_W = 2 + CM_CHK_W + 32 * LANES;
  localparam integer DEPTH = 8;
  localparam integer PW = ZW + 18;
  localparam integer OUT_LIMIT = DEPTH - 5;

  input wire clk;
  input wire rst_in_n;
  input wire ctl_clear;
  input wire ro_valid;
  input wire ro_head;
  input wire ro_half;
  input wire [CM_TPD_J_W-1:0] ro_lane;
  input wire ro_swap;
  input wire [3:0] ro_rot;
  input wire [16:0] ro_f;
  input wire [3:0] ro_e;
  input wire [CM_CHK_W-1:0] ro_chk;
  input wire [NJ*NB*2*ZW-1:0] lane_data;
  output wire out_room;
  output wire out_idle;
  output wire tpd_x_valid;
  input wire tpd_x_ready;
  output wire [1:0] tpd_x_kind;
  output wire [CM_CHK_W-1:0] tpd_x_chk;
  output wire [LANES*32-1:0] tpd_x_data;

  // RESET STAGE
  wire rst_n;

  cm_rst_stage u_rst_stage (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_n)
  );

  // TOKENS
  // Stage 1 meets the read data of the lanes, stage 2 selects the lane and puts the banks in
  // time order, stage 3 multiplies, stage 4 rounds.
  reg [4:1] v_q;
  reg [4:1] head_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_q <= 4'd0;
    end else if (ctl_clear) begin
      v_q <= 4'd0;
    end else begin
      v_q <= {v_q[3:1], ro_valid};
    end
  end

  always @(posedge clk) begin
    head_q <= {head_q[3:1], ro_head};
  end

  reg [CM_TPD_J_W-1:0] s1_lane;
  reg s1_swap;
  reg [3:0] s1_rot;
  reg [3:1] half_q;
  reg [16:0] s1_f;
  reg [16:0] s2_f;
  reg [3:0] s1_e;
  reg [3:0] s2_e;
  reg [3:0] s3_e;
  reg [CM_CHK_W-1:0] s1_chk;
  reg [CM_CHK_W-1:0] s2_chk;
  reg [CM_CHK_W-1:0] s3_chk;
  reg [CM_CHK_W-1:0] s4_chk;
  reg signed [ZW-1:0] s2_i[0:NB-1];
  reg signed [ZW-1:0] s2_q[0:NB-1];
  reg signed [PW-1:0] s3_i[0:NB-1];
  reg signed [PW-1:0] s3_q[0:NB-1];
  reg [32*NB-1:0] s4_res;

  // Lane numbers past the last lane never occur and read zero
  wire [(1<<CM_TPD_J_W)*NB*2*ZW-1:0] lane_span = {
    {(((1 << CM_TPD_J_W) - NJ) * NB * 2 * ZW) {1'b0}}, lane_data
  };
  wire [NB*2*ZW-1:0] lane_words = lane_span[s1_lane*NB*2*ZW+:NB*2*ZW];

  function automatic [15:0] round_clip;
    input signed [PW-1:0] value;
    input [3:0] e;
    reg signed [PW:0] total;
    begin
      total = {value[PW-1], value};
      if (e != 4'd0) begin
        total = total + ({{PW{1'b0}}, 1'b1} << (e - 4'd1));
        total = total >>> e;
      end
      if (total > $signed({{(PW - 14) {1'b0}}, 15'h7FFF})) begin
        round_clip = 16'h7FFF;
      end else if (total < -$signed({{(PW - 14) {1'b0}}, 15'h7FFF})) begin
        round_clip = 16'h8001;
      end else begin
        round_clip = total[15:0];
      end
    end
  endfunction

  // Sample 4 e + k of the item is in bank {e ^ swap, k + rot_e}.
  function automatic [2:0] bank_of;
    input [2:0] position;
    input swap;
    input [3:0] rot;
    reg [1:0] turn;
    begin
      turn = position[2] ? rot[3:2] : rot[1:0];
      bank_of = {position[2] ^ swap, position[1:0] + turn};
    end
  endfunction

  integer k;

  always @(posedge clk) begin
    s1_lane <= ro_lane;
    s1_swap <= ro_swap;
    s1_rot  <= ro_rot;
    s1_f    <= ro_f;
    s1_e    <= ro_e;
    s1_chk  <= ro_chk;
    half_q  <= {half_q[2:1], ro_half};

    s2_f    <= s1_f;
    s2_e    <= s1_e;
    s2_chk  <= s1_chk;
    s3_e    <= s2_e;
    s3_chk  <= s2_chk;
    s4_chk  <= s3_chk;

    for (k = 0; k < NB; k = k + 1) begin
      s2_i[k] <= lane_words[bank_of(k[2:0], s1_swap, s1_rot)*2*ZW+:ZW];
      s2_q[k] <= lane_words[bank_of(k[2:0], s1_swap, s1_rot)*2*ZW+ZW+:ZW];
      s3_i[k] <= s2_i[k] * $signed({1'b0, s2_f});
      s3_q[k] <= s2_q[k] * $signed({1'b0, s2_f});
      if (half_q[3] && (k >= NB / 2)) begin
        s4_res[32*k+:32] <= 32'd0;
      end else begin
        s4_res[32*k+:32] <= {round_clip(s3_q[k], s3_e), round_clip(s3_i[k], s3_e)};
      end
    end
  end

  // ITEMS
  // Every token gives one item; the last item of a chunk of odd N holds four samples.
  wire push = v_q[4];
  wire [ITEM_W-1:0] push_item = head_q[4] ? {CM_KIND_HEAD, s4_chk, {(LANES * 32) {1'b0}}} :
      {CM_KIND_DATA, s4_chk, s4_res};

  // OUTPUT FIFO
  wire [$clog2(DEPTH+1)-1:0] fifo_count;
  wire fifo_in_ready;
  wire [ITEM_W-1:0] fifo_item;

  cm_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (push_item),
      .out_valid(tpd_x_valid),
      .out_ready(tpd_x_ready),
      .out_data (fifo_item),
      .count    (fifo_count)
  );

  assign {tpd_x_kind, tpd_x_chk, tpd_x_data} = fifo_item;

  // The five tokens in flight and the one issued with this room can each add an item.
  assign out_room = (fifo_count < OUT_LIMIT[$clog2(DEPTH+1)-1:0]);
  assign out_idle = !(|v_q) && !tpd_x_valid;

  wire unused_out = fifo_in_ready;

endmodule
