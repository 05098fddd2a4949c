module cm_formal_bresp (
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
    bresp
);

  localparam integer ANTENNAS = 8;
  localparam integer GAP = 4;  // write port ready at least one cycle in GAP
  localparam integer MAX_LEN = 48;  // longest burst of another source at this size
  localparam integer B_GAP = 33;  // cycles between responses while a burst is fully pushed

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

  // UNIT UNDER PROOF
  wire [WR_SRCS-1:0] src_grant;
  wire awvalid;
  wire wvalid;
  wire wlast;
  wire idle;
  wire resp_valid;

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
      .resp_valid     (resp_valid),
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
  // other burst is at most MAX_LEN beats long.
  reg [WR_SRCS-1:0] req_q;
  reg [WR_SRCS*9-1:0] len_q;
  integer s;

  always @(posedge clk) begin
    req_q <= src_req_valid & ~src_grant;
    len_q <= src_req_len;
  end

  always @(*) begin
    if (!init_q && !ctl_clear) begin
      for (s = 0; s < WR_SRCS; s = s + 1) begin
        if (req_q[s]) begin
          assume (src_req_valid[s]);
          assume (src_req_len[s*9+:9] == len_q[s*9+:9]);
        end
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

  // PROPERTY
  // While the B tracker holds a burst that is no longer being pushed, a response is taken
  // at least once in B_GAP cycles. Responses come in issue order, so a burst whose last
  // beat is pushed is answered after at most WR_OUTSTANDING x B_GAP cycles.
  wire pushing = u_axi.pushing_q;
  wire waiting = {1'b0, u_axi.bt_count} > {6'd0, pushing};
  wire popped = resp_valid;
  reg [6:0] drain_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_wait_q <= 7'd0;
    end else begin
      drain_wait_q <= (waiting && !popped) ? drain_wait_q + 7'd1 : 7'd0;
    end
  end

  // Helpers, as in the grant bound of the write arbiter: every granted burst is being
  // pushed, has its last beat in the W FIFO, or waits for its B response, and the FIFO
  // pointers and counts stay in range.
  reg [3:0] lasts_q;  // last beats in the W FIFO
  reg [3:0] fifo_lasts;
  wire [WR_WFIFO_DEPTH-1:0] fifo_last;
  wire [2:0] fifo_count = u_axi.u_wfifo.count_q;
  wire [2:0] fifo_rd = u_axi.u_wfifo.rd_ptr_q;
  integer e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lasts_q <= 4'd0;
    else lasts_q <= lasts_q + {3'd0, u_axi.push_end} - {3'd0, w_end};
  end

  genvar g;
  generate
    for (g = 0; g < WR_WFIFO_DEPTH; g = g + 1) begin : g_last
      assign fifo_last[g] = u_axi.u_wfifo.mem_q[g][8*ANTENNAS+ANTENNAS];
    end
  endgenerate

  // Remaining cycles of the oldest burst: its beats up to its last one in the W FIFO, its
  // address if still waiting, and its B response, each bounded by the GAP rule.
  reg [3:0] head_beats;
  reg head_found;
  reg [7:0] remaining;

  always @(*) begin
    fifo_lasts = 4'd0;
    head_beats = 4'd0;
    head_found = 1'b0;
    for (e = 0; e < WR_WFIFO_DEPTH; e = e + 1) begin
      if (e < fifo_count) begin
        fifo_lasts = fifo_lasts + {3'd0, fifo_last[(fifo_rd+e)%WR_WFIFO_DEPTH]};
        if (!head_found) begin
          head_beats = e[3:0] + 4'd1;
          head_found = fifo_last[(fifo_rd+e)%WR_WFIFO_DEPTH];
        end
      end
    end
    if (due_q != 7'd0) remaining = GAP - 1 - {5'd0, b_gap_q};
    else if (u_axi.wok_q == 6'd0)
      remaining = GAP - {5'd0, aw_gap_q} + {4'd0, head_beats} * GAP + GAP;
    else remaining = {4'd0, head_beats} * GAP - {5'd0, w_gap_q} + GAP;
  end

  always @(*) begin
    if (!init_q) begin
      assert (drain_wait_q < B_GAP);
      assert ({1'b0, u_axi.bt_count} == due_q + {6'd0, pushing} + {3'd0, lasts_q});
      assert (lasts_q == fifo_lasts);
      assert ({2'd0, u_axi.wok_q} + {6'd0, u_axi.aw_valid_q} == {6'd0, pushing} + {3'd0, lasts_q});
      assert (!pushing || u_axi.push_left_q != 9'd0);
      assert (fifo_count <= WR_WFIFO_DEPTH);
      assert (fifo_rd < WR_WFIFO_DEPTH);
      assert (u_axi.u_wfifo.wr_ptr_q == (fifo_rd + fifo_count) % WR_WFIFO_DEPTH);
      assert (u_axi.bt_count <= WR_OUTSTANDING);
      assert (due_q <= WR_OUTSTANDING);
      assert (u_axi.run_q || (u_axi.bt_count == 6'd0 && due_q == 7'd0 && !pushing));
      assert (aw_gap_q < GAP && w_gap_q < GAP && b_gap_q < GAP);
      if (waiting) begin
        assert (due_q != 7'd0 || head_found);
        assert ({1'b0, drain_wait_q} + remaining <= B_GAP - 1);
      end else begin
        assert (drain_wait_q == 7'd0);
      end
    end
  end

endmodule
