// READ MANAGER ORDER AND DEPTH
module cm_cover_rd (
    input wire       clk,
    input wire       rst_n,
    input wire       arvalid,
    input wire       arready,
    input wire [4:0] arid,
    input wire       rvalid,
    input wire       rready,
    input wire [4:0] rid,
    input wire       rlast,
    output reg [7:0] outstanding
);

  reg [31:0] busy;
  reg [15:0] issued[0:31];  // issue number of the oldest open burst of each ID
  reg [ 7:0] open_count[0:31];
  reg [15:0] next_issue;
  reg [ 4:0] last_rid;
  reg        last_open;  // the previous beat did not end its burst

  wire ar_take = arvalid && arready;
  wire r_take = rvalid && rready;
  wire r_end = r_take && rlast;

  reg older_open;
  integer id;
  always @* begin
    older_open = 1'b0;
    for (id = 0; id < 32; id = id + 1) begin
      if (busy[id] && id != rid && issued[id] < issued[rid]) older_open = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy <= 32'd0;
      next_issue <= 16'd0;
      outstanding <= 8'd0;
      last_open <= 1'b0;
      for (id = 0; id < 32; id = id + 1) open_count[id] <= 8'd0;
    end else begin
      outstanding <= outstanding + {7'd0, ar_take} - {7'd0, r_end};
      if (ar_take) begin
        next_issue <= next_issue + 16'd1;
        if (!busy[arid] || (r_end && rid == arid && open_count[arid] == 8'd1)) begin
          issued[arid] <= next_issue;
        end
      end
      for (id = 0; id < 32; id = id + 1) begin
        if (ar_take && arid == id[4:0] && !(r_end && rid == id[4:0])) begin
          open_count[id] <= open_count[id] + 8'd1;
          busy[id] <= 1'b1;
        end else if (r_end && rid == id[4:0] && !(ar_take && arid == id[4:0])) begin
          open_count[id] <= open_count[id] - 8'd1;
          busy[id] <= open_count[id] != 8'd1;
        end
      end
      if (r_take) begin
        last_rid  <= rid;
        last_open <= !rlast;
      end
    end
  end

  c_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n) r_take && last_open && rid != last_rid);
  c_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n) r_end && older_open);
  c_32_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding >= 8'd32);

endmodule

// TOP LEVEL PORTS
module cm_cover_top #(
    parameter integer BEAT_BYTES = 8
) (
    input wire        clk,
    input wire        rst_n,
    input wire        ctl_quiesce,  // from the SOFT_RESET write until READY returns
    input wire        a_arvalid,
    input wire        a_arready,
    input wire [ 4:0] a_arid,
    input wire        a_rvalid,
    input wire        a_rready,
    input wire [ 4:0] a_rid,
    input wire        a_rlast,
    input wire        b_arvalid,
    input wire        b_arready,
    input wire [ 4:0] b_arid,
    input wire        b_rvalid,
    input wire        b_rready,
    input wire [ 4:0] b_rid,
    input wire        b_rlast,
    input wire        c_arvalid,
    input wire        c_arready,
    input wire [ 4:0] c_arid,
    input wire        c_rvalid,
    input wire        c_rready,
    input wire [ 4:0] c_rid,
    input wire        c_rlast,
    input wire        awvalid,
    input wire        awready,
    input wire [39:0] awaddr,
    input wire [ 7:0] awlen,
    input wire        wvalid,
    input wire        wready,
    input wire        wlast,
    input wire        bvalid,
    input wire        bready,
    input wire [ 1:0] bresp,
    input wire        lite_arvalid,
    input wire        lite_awvalid
);

  wire [7:0] reads_a;
  wire [7:0] reads_b;
  wire [7:0] reads_c;

  cm_cover_rd u_rd_a (
      .clk(clk),
      .rst_n(rst_n),
      .arvalid(a_arvalid),
      .arready(a_arready),
      .arid(a_arid),
      .rvalid(a_rvalid),
      .rready(a_rready),
      .rid(a_rid),
      .rlast(a_rlast),
      .outstanding(reads_a)
  );

  cm_cover_rd u_rd_b (
      .clk(clk),
      .rst_n(rst_n),
      .arvalid(b_arvalid),
      .arready(b_arready),
      .arid(b_arid),
      .rvalid(b_rvalid),
      .rready(b_rready),
      .rid(b_rid),
      .rlast(b_rlast),
      .outstanding(reads_b)
  );

  cm_cover_rd u_rd_c (
      .clk(clk),
      .rst_n(rst_n),
      .arvalid(c_arvalid),
      .arready(c_arready),
      .arid(c_arid),
      .rvalid(c_rvalid),
      .rready(c_rready),
      .rid(c_rid),
      .rlast(c_rlast),
      .outstanding(reads_c)
  );

  reg        rst_q;
  reg        quiesce_q;
  reg        burst_open;  // beats of the current W burst sent, wlast not yet
  reg        split_seen;
  reg [39:0] last_end;

  wire aw_take = awvalid && awready;
  wire w_take = wvalid && wready;
  wire [39:0] aw_end = awaddr + ({32'd0, awlen} + 40'd1) * BEAT_BYTES;
  wire reads_open = reads_a != 8'd0 || reads_b != 8'd0 || reads_c != 8'd0;
  wire lite_request = lite_arvalid || lite_awvalid;

  always @(posedge clk) begin
    rst_q   <= rst_n;
    quiesce_q <= ctl_quiesce;
    if (!rst_n) begin
      burst_open <= 1'b0;
      last_end   <= 40'd0;
    end else begin
      if (w_take) burst_open <= !wlast;
      if (aw_take) last_end <= aw_end;
    end
  end

  // Split at 4 KB: a burst starts on the page boundary where the previous one ended
  always @* split_seen = aw_take && awaddr[11:0] == 12'd0 && awaddr == last_end && awaddr != 40'd0;

  c_write_split_4k :
  cover property (@(posedge clk) disable iff (!rst_n) split_seen);
  c_write_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp != 2'b00);
  c_access_after_hard_reset :
  cover property (@(posedge clk) rst_n && !rst_q && lite_request);
  c_access_after_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n) !ctl_quiesce && quiesce_q && lite_request);
  c_hard_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && rst_q && burst_open && reads_open);
  c_soft_reset_in_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_quiesce && !quiesce_q && burst_open && reads_open);

endmodule

// COMPLETION QUEUE
module cm_cover_cq (
    input wire         clk,
    input wire         rst_n,
    input wire         clear,
    input wire [ 39:5] cfg_cq_base,
    input wire         cq_wait,
    input wire         ctl_cqe_valid,
    input wire         ctl_cqe_ready,
    input wire [ 39:0] ctl_cqe_addr,
    input wire [255:0] ctl_cqe_data
);

  reg        posted;
  reg [15:0] last_index;

  wire post = ctl_cqe_valid && ctl_cqe_ready;
  wire [15:0] ring_index = ctl_cqe_data[47:32];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      posted <= 1'b0;
      last_index <= 16'd0;
    end else if (post) begin
      posted <= 1'b1;
      last_index <= ring_index;
    end
  end

  c_cq_full :
  cover property (@(posedge clk) disable iff (!rst_n) cq_wait);
  c_cq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) post && posted && ctl_cqe_addr == {cfg_cq_base, 5'd0});
  c_completion_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n) post && posted && ring_index < last_index
                  && ring_index != 16'd0);

endmodule

// DESCRIPTOR READS
module cm_cover_drd (
    input wire clk,
    input wire rst_n,
    input wire tmo_valid
);

  c_descriptor_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) tmo_valid);

endmodule

// BINDINGS
bind cm_top cm_cover_top #(
    .BEAT_BYTES(ANTENNAS)
) u_cover_top (
    .clk(clk),
    .rst_n(rst_n),
    .ctl_quiesce(ctl_quiesce),
    .a_arvalid(m_axi_a_arvalid),
    .a_arready(m_axi_a_arready),
    .a_arid(m_axi_a_arid),
    .a_rvalid(m_axi_a_rvalid),
    .a_rready(m_axi_a_rready),
    .a_rid(m_axi_a_rid),
    .a_rlast(m_axi_a_rlast),
    .b_arvalid(m_axi_b_arvalid),
    .b_arready(m_axi_b_arready),
    .b_arid(m_axi_b_arid),
    .b_rvalid(m_axi_b_rvalid),
    .b_rready(m_axi_b_rready),
    .b_rid(m_axi_b_rid),
    .b_rlast(m_axi_b_rlast),
    .c_arvalid(m_axi_c_arvalid),
    .c_arready(m_axi_c_arready),
    .c_arid(m_axi_c_arid),
    .c_rvalid(m_axi_c_rvalid),
    .c_rready(m_axi_c_rready),
    .c_rid(m_axi_c_rid),
    .c_rlast(m_axi_c_rlast),
    .awvalid(m_axi_w_awvalid),
    .awready(m_axi_w_awready),
    .awaddr(m_axi_w_awaddr),
    .awlen(m_axi_w_awlen),
    .wvalid(m_axi_w_wvalid),
    .wready(m_axi_w_wready),
    .wlast(m_axi_w_wlast),
    .bvalid(m_axi_w_bvalid),
    .bready(m_axi_w_bready),
    .bresp(m_axi_w_bresp),
    .lite_arvalid(s_axil_arvalid),
    .lite_awvalid(s_axil_awvalid)
);

bind cm_ctl_cq cm_cover_cq u_cover_cq (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .cfg_cq_base(cfg_cq_base),
    .cq_wait(cq_wait),
    .ctl_cqe_valid(ctl_cqe_valid),
    .ctl_cqe_ready(ctl_cqe_ready),
    .ctl_cqe_addr(ctl_cqe_addr),
    .ctl_cqe_data(ctl_cqe_data)
);

bind cm_fetch_drd cm_cover_drd u_cover_drd (
    .clk(clk),
    .rst_n(rst_n),
    .tmo_valid(tmo_valid)
);
