// Reset release checks of cm_top: one release edge for every block, and quiet ports until then.
module cm_reset_sva #(
    parameter integer BLOCKS = 27
) (
    input wire clk,
    input wire rst_n,
    input wire rst_sync_n,
    input wire [BLOCKS-1:0] block_rst_n,

    input wire s_axil_awready,
    input wire s_axil_wready,
    input wire s_axil_bvalid,
    input wire s_axil_arready,
    input wire s_axil_rvalid,
    input wire m_axi_a_arvalid,
    input wire m_axi_a_rready,
    input wire m_axi_b_arvalid,
    input wire m_axi_b_rready,
    input wire m_axi_c_arvalid,
    input wire m_axi_c_rready,
    input wire m_axi_w_awvalid,
    input wire m_axi_w_wvalid,
    input wire m_axi_w_bready
);

  // EDGES SEEN
  // A two-state random start leaves the stages and the synchronizer unrelated until the
  // first edge has cleared them, and the release check looks one edge back, so the checks
  // start at the third edge.
  bit [1:0] edges = 2'd0;

  always @(posedge clk) if (edges != 2'd3) edges <= edges + 2'd1;

  wire checking = edges == 2'd3;

  // Edges at which rst_n was sampled high, counted up to three
  bit [1:0] high_edges = 2'd0;

  always @(posedge clk) begin
    if (!rst_n) high_edges <= 2'd0;
    else if (high_edges != 2'd3) high_edges <= high_edges + 2'd1;
  end

  wire any_output = s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready
      || s_axil_rvalid || m_axi_a_arvalid || m_axi_a_rready || m_axi_b_arvalid
      || m_axi_b_rready || m_axi_c_arvalid || m_axi_c_rready || m_axi_w_awvalid
      || m_axi_w_wvalid || m_axi_w_bready;

  // RELEASE
  // Each block's stage follows the synchronizer one edge later, so all blocks hold the
  // same reset at every edge.
  reset_same_edge :
  assert property (@(posedge clk) disable iff (1'b0)
    checking |-> block_rst_n == {BLOCKS{rst_sync_n && $past(rst_sync_n)}})
  else $error("block resets %b differ from the synchronizer delayed by one edge", block_rst_n);

  reset_ports_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
    checking && block_rst_n != {BLOCKS{1'b1}} |-> !any_output)
  else $error("a valid or ready output is high while a block is still in reset");

  reset_register_port :
  assert property (@(posedge clk) disable iff (1'b0)
    checking && high_edges != 2'd3 |-> !(s_axil_awready || s_axil_wready || s_axil_arready))
  else $error("a register port ready is high before the third edge with rst_n high");

  reset_release_cover :
  cover property (@(posedge clk) checking && high_edges == 2'd3 && $rose(s_axil_arready));

endmodule

bind cm_top cm_reset_sva #(
    .BLOCKS(27)
) u_reset_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .rst_sync_n     (rst_sync_n),
    .block_rst_n    ({
      u_ctl.rst_n,
      u_fetch.rst_n,
      u_cond.rst_n,
      u_gram.rst_n,
      u_chol.rst_n,
      u_solve.rst_n,
      u_comb.rst_n,
      u_demap.rst_n,
      u_demap_tp.rst_n,
      u_tpd.u_in.rst_n,
      u_tpd.u_addr.rst_n,
      u_tpd.u_seq.rst_n,
      u_tpd.u_out.rst_n,
      u_tpd.g_lane[0].u_lane.rst_n,
      u_tpd.g_lane[1].u_lane.rst_n,
      u_tpd.g_lane[2].u_lane.rst_n,
      u_tpd.g_lane[3].u_lane.rst_n,
      u_tpd.g_lane[4].u_lane.rst_n,
      u_tpd.g_lane[5].u_lane.rst_n,
      u_tpd.g_lane[6].u_lane.rst_n,
      u_tpd.g_lane[7].u_lane.rst_n,
      u_tpd.g_lane[8].u_lane.rst_n,
      u_tpd.g_lane[9].u_lane.rst_n,
      u_tpd.g_lane[10].u_lane.rst_n,
      u_tpd.g_lane[11].u_lane.rst_n,
      u_tpd.g_lane[12].u_lane.rst_n,
      u_wr.rst_n
    }),
    .s_axil_awready (s_axil_awready),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid),
    .m_axi_a_arvalid(m_axi_a_arvalid),
    .m_axi_a_rready (m_axi_a_rready),
    .m_axi_b_arvalid(m_axi_b_arvalid),
    .m_axi_b_rready (m_axi_b_rready),
    .m_axi_c_arvalid(m_axi_c_arvalid),
    .m_axi_c_rready (m_axi_c_rready),
    .m_axi_w_awvalid(m_axi_w_awvalid),
    .m_axi_w_wvalid (m_axi_w_wvalid),
    .m_axi_w_bready (m_axi_w_bready)
);
