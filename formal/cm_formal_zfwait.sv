module cm_formal_zfwait (
    clk,
    rst_n,
    ctl_clear,
    ctl_quiesce,
    src_req_valid,
    src_req_len,
    zf_pending,
    awready,
    wready,
    bvalid,
    bresp,
    watch_src
);

  localparam integer ANTENNAS = 8;
  localparam integer GAP = 4;  // write port ready at least one cycle in GAP
  localparam integer MAX_LEN = 48;  // longest burst of another source at this size
  localparam integer PUSH_GAP = 12;  // cycles between beats pushed into the W FIFO
  localparam integer GRANT_GAP = 64;  // cycles from a free arbiter to its grant

  `include "cm_defs.vh"
  `include "cm_wr.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ctl_quiesce;
  input wire [WR_SRCS-1:0] src_req_valid;
  input wire [WR_SRCS*9-1:0] src_req_len;
  input wire zf_pending;
  input wire awready;
  input wire wready;
  input wire bvalid;
  input wire [1:0] bresp;
  input wire [1:0] watch_src;  // rotating source whose wait the share proof follows

  // UNIT UNDER PROOF
  wire [WR_SRCS-1:0] src_grant;
  wire awvalid;
  wire wvalid;
  wire wlast;
  wire idle;

  cm_wr_axi #(
      .ANTENNAS(ANTENNAS)
  ) u_axi (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_clear      (ctl_clear),
      .ctl_quiesce    (ctl_quiesce),
      .src_req_valid  (src_req_valid),
      .src_req_addr   ({(WR_SRCS * 40) {1'b0}}),
      .src_req_len    (src_req_len),
      .src_req_tag    ({(WR_SRCS * WR_TAG_W) {1'b0}}),
      .zf_pending     (zf_pending),
      .src_grant      (src_grant),
      .src_take       (),
      .src_beat_data  ({(WR_SRCS * 8 * ANTENNAS) {1'b0}}),
      .src_beat_strb  ({(WR_SRCS * ANTENNAS) {1'b0}}),
      .grant_valid    (),
      .grant_tag      (),
      .grant_last     (),
      .resp_valid     (),
      .resp_tag       (),
      .resp_err       (),
      .idle           (idle),
      .m_axi_w_awid   (),
      .m_axi_w_awaddr (),
      .m_axi_w_awlen  (),
      .m_axi_w_awsize (),
      .m_axi_w_awburst(),
      .m_axi_w_awvalid(awvalid),
      .m_axi_w_awready(awready),
      .m_axi_w_wdata  (),
      .m_axi_w_wstrb  (),
      .m_axi_w_wlast  (wlast),
      .m_axi_w_wvalid (wvalid),
      .m_axi_w_wready (wready),
      .m_axi_w_bid    (4'd0),
      .m_axi_w_bresp  (bresp),
      .m_axi_w_bvalid (bvalid),
      .m_axi_w_bready ()
  );

  // RESET
  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
  end

  // SOURCES
  // A request holds until its grant, zero-fill asks for at most its own cap, and every
  // other burst is at most MAX_LEN beats long. The report source may drop its request
  // before the grant, because its first burst waits while its report is not ready.
  reg [WR_SRCS-1:0] req_q;
  reg [WR_SRCS*9-1:0] len_q;
  integer s;

  always @(posedge clk) begin
    req_q <= src_req_valid & ~src_grant;
    len_q <= src_req_len;
  end

  // The grant bound holds for any request pattern, so its proof drops the holding rule.
  always @(*) begin
    if (!init_q && !ctl_clear) begin
      for (s = 0; s < WR_SRCS; s = s + 1) begin
`ifndef GRANT
        if (req_q[s] && s != WR_SRC_RPT) begin
          assume (src_req_valid[s]);
          assume (src_req_len[s*9+:9] == len_q[s*9+:9]);
        end
`endif
        if (src_req_valid[s]) begin
          assume (src_req_len[s*9+:9] != 9'd0);
          if (s == WR_SRC_ZF) assume (src_req_len[s*9+:9] <= WR_ZF_MAX_BEATS);
          else assume (src_req_len[s*9+:9] <= MAX_LEN);
        end
      end
      if (src_req_valid[WR_SRC_ZF]) assume (zf_pending);
    end
  end

  // SUBORDINATE
  // A B response follows only a burst whose last beat has gone, and awready, wready and
  // a due B response each come at least once in every GAP cycles.
  reg [6:0] due_q;  // bursts written and not answered
  reg [2:0] aw_gap_q;
  reg [2:0] w_gap_q;
  reg [2:0] b_gap_q;

  wire w_end = wvalid && wready && wlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q    <= 7'd0;
      aw_gap_q <= 3'd0;
      w_gap_q  <= 3'd0;
      b_gap_q  <= 3'd0;
    end else if (ctl_clear) begin
      due_q    <= 7'd0;
      aw_gap_q <= 3'd0;
      w_gap_q  <= 3'd0;
      b_gap_q  <= 3'd0;
    end else begin
      due_q    <= due_q + {6'd0, w_end} - {6'd0, bvalid};
      aw_gap_q <= awready ? 3'd0 : aw_gap_q + 3'd1;
      w_gap_q  <= wready ? 3'd0 : w_gap_q + 3'd1;
      b_gap_q  <= (bvalid || due_q == 7'd0) ? 3'd0 : b_gap_q + 3'd1;
    end
  end

  always @(*) begin
    if (!init_q) begin
      if (bvalid) assume (due_q != 7'd0);
      assume (aw_gap_q < GAP - 1 || awready);
      assume (w_gap_q < GAP - 1 || wready);
      assume (b_gap_q < GAP - 1 || due_q == 7'd0 || bvalid);
      assume (!ctl_quiesce);
      assume (!ctl_clear);
    end
  end

  // PROPERTIES
  // A pushing burst moves a beat at least once in PUSH_GAP cycles, a request meets a free
  // arbiter and is granted within GRANT_GAP cycles, and a waiting zero-fill request lets
  // at most three grants of other sources go first.
  reg [7:0] push_wait_q;
  reg [7:0] grant_wait_q;
  reg [2:0] passed_q;

  wire pushing = u_axi.pushing_q;
  wire zf_grant = src_grant[WR_SRC_ZF];
  wire other_grant = |(src_grant & ~(5'd1 << WR_SRC_ZF));
  wire zf_waiting = src_req_valid[WR_SRC_ZF] && !zf_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_wait_q  <= 8'd0;
      grant_wait_q <= 8'd0;
      passed_q     <= 3'd0;
    end else begin
      push_wait_q  <= (pushing && !u_axi.push_now) ? push_wait_q + 8'd1 : 8'd0;
      grant_wait_q <= (|src_req_valid && !pushing && !(|src_grant)) ? grant_wait_q + 8'd1 : 8'd0;
      passed_q     <= zf_waiting ? passed_q + {2'd0, other_grant} : 3'd0;
    end
  end

`ifdef FAIR
  // ROUND-ROBIN SHARE
  // While a burst of one of the four rotating sources waits, each other rotating source
  // is granted at most once and zero-fill at most four times, so at most seven grants
  // pass it.
  reg [1:0] watch_q;
  reg [WR_SRC_ZF-1:0] rr_passed_q;  // rotating sources granted while the watched one waits
  reg [2:0] zf_passed_q;
  wire [2:0] watched = {1'b0, watch_src};
  wire watch_waiting = src_req_valid[watched] && !src_grant[watched];
  wire [WR_SRC_ZF-1:0] rr_grant = src_grant[WR_SRC_ZF-1:0];
  reg [2:0] passed_all;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_passed_q <= {WR_SRC_ZF{1'b0}};
      zf_passed_q <= 3'd0;
    end else if (!watch_waiting) begin
      rr_passed_q <= {WR_SRC_ZF{1'b0}};
      zf_passed_q <= 3'd0;
    end else begin
      rr_passed_q <= rr_passed_q | rr_grant;
      if (zf_grant && zf_passed_q != 3'd7) zf_passed_q <= zf_passed_q + 3'd1;
    end
  end

  always @(posedge clk) begin
    watch_q <= watch_src;
  end

  always @(*) begin
    if (!init_q) assume (watch_src == watch_q);
  end

  always @(*) begin
    passed_all = {2'd0, rr_passed_q[0]} + {2'd0, rr_passed_q[1]} + {2'd0, rr_passed_q[2]}
        + {2'd0, rr_passed_q[3]} + zf_passed_q;
  end

`endif
`ifdef GRANT
  // Helpers of the grant bound: every granted burst is being pushed, has its last beat in
  // the W FIFO, or waits for its B response.
  reg [3:0] lasts_q;  // last beats in the W FIFO
  reg [3:0] fifo_lasts;
  wire [WR_WFIFO_DEPTH-1:0] fifo_last;
  integer e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lasts_q <= 4'd0;
    else lasts_q <= lasts_q + {3'd0, u_axi.push_end} - {3'd0, w_end};
  end

  always @(*) begin
    fifo_lasts = 4'd0;
    for (e = 0; e < WR_WFIFO_DEPTH; e = e + 1) begin
      if (e < u_axi.u_wfifo.count_q) begin
        fifo_lasts = fifo_lasts + {3'd0, fifo_last[(u_axi.u_wfifo.rd_ptr_q+e)%WR_WFIFO_DEPTH]};
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < WR_WFIFO_DEPTH; g = g + 1) begin : g_last
      assign fifo_last[g] = u_axi.u_wfifo.mem_q[g][8*ANTENNAS+ANTENNAS];
    end
  endgenerate

`endif

  always @(*) begin
    if (!init_q) begin
`ifdef PUSH
      assert (push_wait_q < PUSH_GAP);
`endif
`ifdef GRANT
      assert (grant_wait_q < GRANT_GAP);
      assert ({1'b0, u_axi.bt_count} == due_q + {6'd0, pushing} + {3'd0, lasts_q});
      assert (lasts_q == fifo_lasts);
      assert ({2'd0, u_axi.wok_q} + {6'd0, u_axi.aw_valid_q} == {6'd0, pushing} + {3'd0, lasts_q});
      assert (!pushing || u_axi.push_left_q != 9'd0);
      assert (u_axi.u_wfifo.count_q <= WR_WFIFO_DEPTH);
      assert (u_axi.u_wfifo.rd_ptr_q < WR_WFIFO_DEPTH);
      assert (u_axi.u_wfifo.wr_ptr_q ==
          (u_axi.u_wfifo.rd_ptr_q + u_axi.u_wfifo.count_q) % WR_WFIFO_DEPTH);
      assert (u_axi.bt_count <= WR_OUTSTANDING);
      assert (due_q <= WR_OUTSTANDING);
      assert (u_axi.run_q || (u_axi.bt_count == 6'd0 && due_q == 7'd0 && !pushing));
`endif
`ifdef FAIR
`ifndef COVER
      // A rotating source granted once while the watched one waits is not granted again.
      if (watch_waiting) assert (!(|(rr_grant & rr_passed_q)));
      assert (zf_passed_q <= 3'd4);
      assert (!rr_passed_q[watched]);
`else
      cover (passed_all == 3'd7 && src_grant[watched]);
`endif
`endif
`ifdef SHARE
      assert (passed_q <= 3'd3);
      if (passed_q == 3'd3) assert (!other_grant || !src_req_valid[WR_SRC_ZF]);
`endif
    end
  end

endmodule
