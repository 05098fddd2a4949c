// Deprecoder output: scales the transformed REs by the chunk factor and packs eight per item.
module cm_tpd_out (
    clk,
    rst_n,
    ctl_clear,
    ro_valid,
    ro_head,
    ro_last,
    ro_lane,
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
  localparam integer QUAD = CM_TPD_BANKS;
  localparam integer ZW = CM_TPD_Z_W;
  localparam integer LANES = CM_TP_LANES;
  localparam integer ITEM_W = 2 + CM_CHK_W + 32 * LANES;
  localparam integer DEPTH = 8;
  localparam integer PW = ZW + 18;
  localparam integer OUT_LIMIT = DEPTH - 4;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ro_valid;
  input wire ro_head;
  input wire ro_last;
  input wire [CM_TPD_J_W-1:0] ro_lane;
  input wire [16:0] ro_f;
  input wire [3:0] ro_e;
  input wire [CM_CHK_W-1:0] ro_chk;
  input wire [NJ*QUAD*2*ZW-1:0] lane_data;
  output wire out_room;
  output wire out_idle;
  output wire tpd_x_valid;
  input wire tpd_x_ready;
  output wire [1:0] tpd_x_kind;
  output wire [CM_CHK_W-1:0] tpd_x_chk;
  output wire [LANES*32-1:0] tpd_x_data;

  // TOKENS
  // Stage 1 meets the read data of the lanes, stage 2 selects the lane, stage 3 multiplies,
  // stage 4 rounds.
  reg [4:1] v_q;
  reg [4:1] head_q;
  reg [4:1] last_q;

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
    last_q <= {last_q[3:1], ro_last};
  end

  reg [CM_TPD_J_W-1:0] s1_lane;
  reg [16:0] s1_f;
  reg [16:0] s2_f;
  reg [3:0] s1_e;
  reg [3:0] s2_e;
  reg [3:0] s3_e;
  reg [CM_CHK_W-1:0] s1_chk;
  reg [CM_CHK_W-1:0] s2_chk;
  reg [CM_CHK_W-1:0] s3_chk;
  reg [CM_CHK_W-1:0] s4_chk;
  reg signed [ZW-1:0] s2_i[0:QUAD-1];
  reg signed [ZW-1:0] s2_q[0:QUAD-1];
  reg signed [PW-1:0] s3_i[0:QUAD-1];
  reg signed [PW-1:0] s3_q[0:QUAD-1];
  reg [32*QUAD-1:0] s4_res;

  wire [QUAD*2*ZW-1:0] lane_words = lane_data[s1_lane*QUAD*2*ZW+:QUAD*2*ZW];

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

  integer k;

  always @(posedge clk) begin
    s1_lane <= ro_lane;
    s1_f    <= ro_f;
    s1_e    <= ro_e;
    s1_chk  <= ro_chk;

    s2_f    <= s1_f;
    s2_e    <= s1_e;
    s2_chk  <= s1_chk;
    s3_e    <= s2_e;
    s3_chk  <= s2_chk;
    s4_chk  <= s3_chk;

    // bank k holds sample 4 g + k of the chunk
    for (k = 0; k < QUAD; k = k + 1) begin
      s2_i[k] <= lane_words[k*2*ZW+:ZW];
      s2_q[k] <= lane_words[k*2*ZW+ZW+:ZW];
      s3_i[k] <= s2_i[k] * $signed({1'b0, s2_f});
      s3_q[k] <= s2_q[k] * $signed({1'b0, s2_f});
      s4_res[32*k+:32] <= {round_clip(s3_q[k], s3_e), round_clip(s3_i[k], s3_e)};
    end
  end

  // PACKER
  // Two tokens of four samples make an item; a chunk of odd N ends with a half item.
  reg [32*QUAD-1:0] pack_q;
  reg half_q;
  reg push;
  reg [ITEM_W-1:0] push_item;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_q <= {(32 * QUAD) {1'b0}};
      half_q <= 1'b0;
    end else if (ctl_clear) begin
      pack_q <= {(32 * QUAD) {1'b0}};
      half_q <= 1'b0;
    end else if (v_q[4] && !head_q[4]) begin
      if (half_q || last_q[4]) begin
        half_q <= 1'b0;
      end else begin
        pack_q <= s4_res;
        half_q <= 1'b1;
      end
    end
  end

  always @* begin
    push = v_q[4] && (head_q[4] || half_q || last_q[4]);
    if (head_q[4]) begin
      push_item = {CM_KIND_HEAD, s4_chk, {(LANES * 32) {1'b0}}};
    end else if (half_q) begin
      push_item = {CM_KIND_DATA, s4_chk, s4_res, pack_q};
    end else begin
      push_item = {CM_KIND_DATA, s4_chk, {(32 * QUAD) {1'b0}}, s4_res};
    end
  end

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

  // The five tokens in flight can add at most one head and three data items.
  assign out_room = (fifo_count < OUT_LIMIT[$clog2(DEPTH+1)-1:0]);
  assign out_idle = !(|v_q) && !tpd_x_valid && !half_q;

  wire unused_out = fifo_in_ready;

endmodule
