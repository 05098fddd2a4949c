// Write arbiter and AXI4 write manager with the response tracker.
module cm_wr_axi #(
    parameter integer ANTENNAS = 64
) (
    clk,
    rst_n,
    ctl_clear,
    ctl_quiesce,
    src_req_valid,
    src_req_addr,
    src_req_len,
    src_req_tag,
    zf_pending,
    src_grant,
    src_take,
    src_beat_data,
    src_beat_strb,
    grant_valid,
    grant_tag,
    grant_last,
    resp_valid,
    resp_tag,
    resp_err,
    idle,
    m_axi_w_awid,
    m_axi_w_awaddr,
    m_axi_w_awlen,
    m_axi_w_awsize,
    m_axi_w_awburst,
    m_axi_w_awvalid,
    m_axi_w_awready,
    m_axi_w_wdata,
    m_axi_w_wstrb,
    m_axi_w_wlast,
    m_axi_w_wvalid,
    m_axi_w_wready,
    m_axi_w_bid,
    m_axi_w_bresp,
    m_axi_w_bvalid,
    m_axi_w_bready
);

  // Shared constant tables: most names are unused in any one module.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_wr.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ctl_quiesce;

  // SOURCES
  input wire [WR_SRCS-1:0] src_req_valid;
  input wire [WR_SRCS*40-1:0] src_req_addr;
  input wire [WR_SRCS*9-1:0] src_req_len;
  input wire [WR_SRCS*WR_TAG_W-1:0] src_req_tag;
  input wire zf_pending;
  output wire [WR_SRCS-1:0] src_grant;
  output wire [WR_SRCS-1:0] src_take;
  input wire [WR_SRCS*8*ANTENNAS-1:0] src_beat_data;
  input wire [WR_SRCS*ANTENNAS-1:0] src_beat_strb;

  // GRANT AND RESPONSE EVENTS
  output wire grant_valid;
  output wire [WR_TAG_W-1:0] grant_tag;
  output wire grant_last;
  output wire resp_valid;
  output wire [WR_TAG_W-1:0] resp_tag;
  output wire resp_err;
  output wire idle;

  // AXI4 WRITE MANAGER
  output wire [3:0] m_axi_w_awid;
  output wire [39:0] m_axi_w_awaddr;
  output wire [7:0] m_axi_w_awlen;
  output wire [2:0] m_axi_w_awsize;
  output wire [1:0] m_axi_w_awburst;
  output wire m_axi_w_awvalid;
  input wire m_axi_w_awready;
  output wire [8*ANTENNAS-1:0] m_axi_w_wdata;
  output wire [ANTENNAS-1:0] m_axi_w_wstrb;
  output wire m_axi_w_wlast;
  output wire m_axi_w_wvalid;
  input wire m_axi_w_wready;
  input wire [3:0] m_axi_w_bid;
  input wire [1:0] m_axi_w_bresp;
  input wire m_axi_w_bvalid;
  output wire m_axi_w_bready;

  localparam integer DW = 8 * ANTENNAS;
  localparam integer BEAT = ANTENNAS;
  localparam integer WF_W = DW + BEAT + 1;
  localparam integer SRC_W = 3;
  localparam integer SIZE_CODE = $clog2(BEAT);
  localparam [2:0] AW_SIZE = SIZE_CODE[2:0];
  localparam integer RR_SRCS = WR_SRC_ZF;  // sources below zero-fill rotate
  localparam integer RR_W = 2;
  localparam integer PAD_SRCS = (1 << SRC_W) - WR_SRCS;

  // STATE
  reg aw_valid_q;
  reg [39:0] aw_addr_q;
  reg [7:0] aw_len_q;
  reg pushing_q;
  reg [SRC_W-1:0] push_src_q;
  reg [8:0] push_left_q;
  reg [5:0] wok_q;  // bursts with AW accepted and W not finished
  reg [8:0] credit_q;
  reg [RR_W-1:0] turn_q;  // rotating source with the highest priority
  reg run_q;

  wire wf_in_ready;
  wire wf_out_valid;
  wire [WF_W-1:0] wf_out_data;
  wire bt_in_ready;
  wire bt_out_valid;
  wire [WR_TAG_W-1:0] bt_out_data;
  wire [$clog2(WR_WFIFO_DEPTH+1)-1:0] wf_count;

  // SOURCE TABLES, PADDED WITH ZEROS TO EVERY SOURCE NUMBER
  wire [(1<<SRC_W)*40-1:0] req_addr_tab = {{(PAD_SRCS * 40) {1'b0}}, src_req_addr};
  wire [(1<<SRC_W)*9-1:0] req_len_tab = {{(PAD_SRCS * 9) {1'b0}}, src_req_len};
  wire [(1<<SRC_W)*WR_TAG_W-1:0] req_tag_tab = {{(PAD_SRCS * WR_TAG_W) {1'b0}}, src_req_tag};
  wire [(1<<SRC_W)*DW-1:0] beat_data_tab = {{(PAD_SRCS * DW) {1'b0}}, src_beat_data};
  wire [(1<<SRC_W)*BEAT-1:0] beat_strb_tab = {{(PAD_SRCS * BEAT) {1'b0}}, src_beat_strb};

  // PUSH INTO THE W FIFO
  wire push_now = pushing_q && wf_in_ready;
  wire push_end = push_now && (push_left_q == 9'd1);
  wire [DW-1:0] push_data = beat_data_tab[push_src_q*DW+:DW];
  wire [BEAT-1:0] push_strb = beat_strb_tab[push_src_q*BEAT+:BEAT];

  // ARBITRATION
  wire aw_free = !aw_valid_q || m_axi_w_awready;
  wire can_grant = run_q && !ctl_quiesce && (!pushing_q || push_end) && aw_free && bt_in_ready;
  wire zf_first = src_req_valid[WR_SRC_ZF] && (credit_q >= WR_ZF_CREDIT[8:0]);
  reg [SRC_W-1:0] pick;
  reg pick_valid;
  reg [RR_W-1:0] candidate;
  integer step;

  // Zero-fill goes first on its credit and otherwise only when no other source asks.
  always @* begin
    pick = WR_SRC_ZF[SRC_W-1:0];
    pick_valid = src_req_valid[WR_SRC_ZF];
    candidate = turn_q;
    if (!zf_first) begin
      for (step = RR_SRCS - 1; step >= 0; step = step - 1) begin
        candidate = turn_q + step[RR_W-1:0];
        if (src_req_valid[{1'b0, candidate}]) begin
          pick = {1'b0, candidate};
          pick_valid = 1'b1;
        end
      end
    end
  end

  wire grant = can_grant && pick_valid;
  wire [8:0] grant_len = req_len_tab[pick*9+:9];

  genvar gsrc;
  generate
    for (gsrc = 0; gsrc < WR_SRCS; gsrc = gsrc + 1) begin : g_src
      localparam [SRC_W-1:0] SRC = gsrc;
      assign src_grant[gsrc] = grant && (pick == SRC);
      assign src_take[gsrc]  = push_now && (push_src_q == SRC);
    end
  endgenerate

  assign grant_valid = grant;
  assign grant_tag   = req_tag_tab[pick*WR_TAG_W+:WR_TAG_W];
  assign grant_last  = grant_tag[WR_TAG_END];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      aw_valid_q <= 1'b0;
      aw_addr_q <= 40'd0;
      aw_len_q <= 8'd0;
      pushing_q <= 1'b0;
      push_src_q <= {SRC_W{1'b0}};
      push_left_q <= 9'd0;
      credit_q <= 9'd0;
      turn_q <= {RR_W{1'b0}};
    end else if (ctl_clear) begin
      run_q <= 1'b1;
      aw_valid_q <= 1'b0;
      aw_addr_q <= 40'd0;
      aw_len_q <= 8'd0;
      pushing_q <= 1'b0;
      push_src_q <= {SRC_W{1'b0}};
      push_left_q <= 9'd0;
      credit_q <= 9'd0;
      turn_q <= {RR_W{1'b0}};
    end else begin
      run_q <= 1'b1;
      if (grant) begin
        aw_valid_q <= 1'b1;
        aw_addr_q <= req_addr_tab[pick*40+:40];
        aw_len_q <= grant_len[7:0] - 8'd1;
        pushing_q <= 1'b1;
        push_src_q <= pick;
        push_left_q <= grant_len;
      end else begin
        if (m_axi_w_awready) begin
          aw_valid_q <= 1'b0;
        end
        if (push_end) begin
          pushing_q <= 1'b0;
        end
        if (push_now) begin
          push_left_q <= push_left_q - 9'd1;
        end
      end

      if (grant && pick != WR_SRC_ZF[SRC_W-1:0]) begin
        turn_q <= pick[RR_W-1:0] + {{(RR_W - 1) {1'b0}}, 1'b1};
      end

      // Zero-fill credit counts other beats granted while zero-fill waits.
      if (!src_req_valid[WR_SRC_ZF] && !zf_pending) begin
        credit_q <= 9'd0;
      end else if (grant && pick == WR_SRC_ZF[SRC_W-1:0]) begin
        credit_q <= 9'd0;
      end else if (grant && credit_q < 9'd256) begin
        credit_q <= credit_q + grant_len;
      end
    end
  end

  // AW CHANNEL
  assign m_axi_w_awid = 4'd0;
  assign m_axi_w_awaddr = aw_addr_q;
  assign m_axi_w_awlen = aw_len_q;
  assign m_axi_w_awsize = AW_SIZE;
  assign m_axi_w_awburst = 2'b01;
  assign m_axi_w_awvalid = aw_valid_q;

  // W FIFO
  cm_fifo #(
      .WIDTH(WF_W),
      .DEPTH(WR_WFIFO_DEPTH)
  ) u_wfifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (push_now),
      .in_ready (wf_in_ready),
      .in_data  ({push_left_q == 9'd1, push_strb, push_data}),
      .out_valid(wf_out_valid),
      .out_ready(m_axi_w_wready && (wok_q != 6'd0)),
      .out_data (wf_out_data),
      .count    (wf_count)
  );

  wire aw_hs = m_axi_w_awvalid && m_axi_w_awready;
  wire w_hs = m_axi_w_wvalid && m_axi_w_wready;

  assign m_axi_w_wvalid = wf_out_valid && (wok_q != 6'd0);
  assign m_axi_w_wdata  = wf_out_data[DW-1:0];
  assign m_axi_w_wstrb  = wf_out_data[DW+:BEAT];
  assign m_axi_w_wlast  = wf_out_data[WF_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wok_q <= 6'd0;
    end else if (ctl_clear) begin
      wok_q <= 6'd0;
    end else begin
      case ({
        aw_hs, w_hs && m_axi_w_wlast
      })
        2'b10:   wok_q <= wok_q + 6'd1;
        2'b01:   wok_q <= wok_q - 6'd1;
        default: wok_q <= wok_q;
      endcase
    end
  end

  // B TRACKER
  wire [5:0] bt_count;

  cm_fifo #(
      .WIDTH(WR_TAG_W),
      .DEPTH(WR_OUTSTANDING)
  ) u_btrack (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_clear),
      .in_valid (grant),
      .in_ready (bt_in_ready),
      .in_data  (grant_tag),
      .out_valid(bt_out_valid),
      .out_ready(m_axi_w_bvalid && m_axi_w_bready),
      .out_data (bt_out_data),
      .count    (bt_count)
  );

  assign m_axi_w_bready = run_q;
  assign resp_valid = m_axi_w_bvalid && m_axi_w_bready && bt_out_valid;
  assign resp_tag = bt_out_data;
  assign resp_err = (m_axi_w_bresp != CM_RESP_OKAY);

  assign idle = !aw_valid_q && !pushing_q && !wf_out_valid && (bt_count == 6'd0);

  // Every write uses ID 0, so responses return in issue order.
  wire unused = ^{m_axi_w_bid, wf_count};

endmodule
