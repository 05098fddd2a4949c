module cm_axi_sva #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer PRBS = 273,
    parameter integer ALLOCS = 24
) (
    input wire clk,
    input wire rst_n,

    input wire [11:0] s_axil_awaddr,
    input wire [ 2:0] s_axil_awprot,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [11:0] s_axil_araddr,
    input wire [ 2:0] s_axil_arprot,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,

    input wire [           4:0] m_axi_a_arid,
    input wire [          39:0] m_axi_a_araddr,
    input wire [           7:0] m_axi_a_arlen,
    input wire [           2:0] m_axi_a_arsize,
    input wire [           1:0] m_axi_a_arburst,
    input wire                  m_axi_a_arvalid,
    input wire                  m_axi_a_arready,
    input wire [           4:0] m_axi_a_rid,
    input wire [8*ANTENNAS-1:0] m_axi_a_rdata,
    input wire [           1:0] m_axi_a_rresp,
    input wire                  m_axi_a_rlast,
    input wire                  m_axi_a_rvalid,
    input wire                  m_axi_a_rready,

    input wire [           4:0] m_axi_b_arid,
    input wire [          39:0] m_axi_b_araddr,
    input wire [           7:0] m_axi_b_arlen,
    input wire [           2:0] m_axi_b_arsize,
    input wire [           1:0] m_axi_b_arburst,
    input wire                  m_axi_b_arvalid,
    input wire                  m_axi_b_arready,
    input wire [           4:0] m_axi_b_rid,
    input wire [8*ANTENNAS-1:0] m_axi_b_rdata,
    input wire [           1:0] m_axi_b_rresp,
    input wire                  m_axi_b_rlast,
    input wire                  m_axi_b_rvalid,
    input wire                  m_axi_b_rready,

    input wire [           4:0] m_axi_c_arid,
    input wire [          39:0] m_axi_c_araddr,
    input wire [           7:0] m_axi_c_arlen,
    input wire [           2:0] m_axi_c_arsize,
    input wire [           1:0] m_axi_c_arburst,
    input wire                  m_axi_c_arvalid,
    input wire                  m_axi_c_arready,
    input wire [           4:0] m_axi_c_rid,
    input wire [8*ANTENNAS-1:0] m_axi_c_rdata,
    input wire [           1:0] m_axi_c_rresp,
    input wire                  m_axi_c_rlast,
    input wire                  m_axi_c_rvalid,
    input wire                  m_axi_c_rready,

    input wire [           3:0] m_axi_w_awid,
    input wire [          39:0] m_axi_w_awaddr,
    input wire [           7:0] m_axi_w_awlen,
    input wire [           2:0] m_axi_w_awsize,
    input wire [           1:0] m_axi_w_awburst,
    input wire                  m_axi_w_awvalid,
    input wire                  m_axi_w_awready,
    input wire [8*ANTENNAS-1:0] m_axi_w_wdata,
    input wire [  ANTENNAS-1:0] m_axi_w_wstrb,
    input wire                  m_axi_w_wlast,
    input wire                  m_axi_w_wvalid,
    input wire                  m_axi_w_wready,
    input wire [           3:0] m_axi_w_bid,
    input wire [           1:0] m_axi_w_bresp,
    input wire                  m_axi_w_bvalid,
    input wire                  m_axi_w_bready,

    input wire irq
);

  localparam integer BEAT_BYTES = ANTENNAS;
  localparam [2:0] FULL_SIZE = 3'($clog2(BEAT_BYTES));
  localparam [1:0] INCR = 2'b01;
  localparam integer AW_DEPTH = 256;
  localparam integer AW_PTR_W = 8;

  // READ MANAGERS, INDEXED A, B, C
  wire [2:0] ar_valid = {m_axi_c_arvalid, m_axi_b_arvalid, m_axi_a_arvalid};
  wire [2:0] ar_ready = {m_axi_c_arready, m_axi_b_arready, m_axi_a_arready};
  wire [2:0] r_ready = {m_axi_c_rready, m_axi_b_rready, m_axi_a_rready};
  wire [2:0][39:0] ar_addr;
  wire [2:0][7:0] ar_len;
  wire [2:0][2:0] ar_size;
  wire [2:0][1:0] ar_burst;
  wire [2:0][4:0] ar_id;

  assign ar_addr[0] = m_axi_a_araddr;
  assign ar_addr[1] = m_axi_b_araddr;
  assign ar_addr[2] = m_axi_c_araddr;
  assign ar_len[0] = m_axi_a_arlen;
  assign ar_len[1] = m_axi_b_arlen;
  assign ar_len[2] = m_axi_c_arlen;
  assign ar_size[0] = m_axi_a_arsize;
  assign ar_size[1] = m_axi_b_arsize;
  assign ar_size[2] = m_axi_c_arsize;
  assign ar_burst[0] = m_axi_a_arburst;
  assign ar_burst[1] = m_axi_b_arburst;
  assign ar_burst[2] = m_axi_c_arburst;
  assign ar_id[0] = m_axi_a_arid;
  assign ar_id[1] = m_axi_b_arid;
  assign ar_id[2] = m_axi_c_arid;

  genvar port;
  generate
    for (port = 0; port < 3; port = port + 1) begin : g_read
      wire [31:0] end_offset = 32'(ar_addr[port][11:0]) + (32'(ar_len[port]) + 1) * BEAT_BYTES;

      ar_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
        ar_valid[port] && !ar_ready[port] |=> ar_valid[port]
          && $stable({ar_id[port], ar_addr[port], ar_len[port], ar_size[port], ar_burst[port]}))
      else $error("read manager %0d: AR changed or dropped before arready", port);

      ar_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
        ar_valid[port] |-> ar_burst[port] == INCR && ar_size[port] == FULL_SIZE
          && ar_addr[port] % BEAT_BYTES == 0)
      else $error("read manager %0d: burst %0d, size %0d at %010h", port, ar_burst[port],
                  ar_size[port], ar_addr[port]);

      ar_4kb :
      assert property (@(posedge clk) disable iff (!rst_n)
        ar_valid[port] |-> end_offset <= 32'd4096)
      else $error("read manager %0d: burst at %010h of %0d beats crosses 4 KB", port,
                  ar_addr[port], ar_len[port] + 1);

      ar_known :
      assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown({ar_valid[port], r_ready[port]}))
      else $error("read manager %0d: arvalid or rready unknown", port);
    end
  endgenerate

  // WRITE MANAGER
  reg [7:0] aw_len_fifo[AW_DEPTH];
  reg [AW_PTR_W:0] aw_write_ptr;
  reg [AW_PTR_W:0] aw_read_ptr;
  reg [8:0] w_beat;
  wire aw_handshake = m_axi_w_awvalid && m_axi_w_awready;
  wire w_handshake = m_axi_w_wvalid && m_axi_w_wready;
  wire [AW_PTR_W:0] aw_waiting = aw_write_ptr - aw_read_ptr;
  wire [7:0] aw_len_front = aw_len_fifo[aw_read_ptr[AW_PTR_W-1:0]];
  wire [31:0] aw_end_offset = 32'(m_axi_w_awaddr[11:0]) - 32'(m_axi_w_awaddr % BEAT_BYTES)
      + (32'(m_axi_w_awlen) + 1) * BEAT_BYTES;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_write_ptr <= '0;
      aw_read_ptr <= '0;
      w_beat <= '0;
    end else begin
      if (aw_handshake) begin
        aw_len_fifo[aw_write_ptr[AW_PTR_W-1:0]] <= m_axi_w_awlen;
        aw_write_ptr <= aw_write_ptr + 1'b1;
      end
      if (w_handshake) begin
        if (m_axi_w_wlast) begin
          w_beat <= '0;
          aw_read_ptr <= aw_read_ptr + 1'b1;
        end else begin
          w_beat <= w_beat + 1'b1;
        end
      end
    end
  end

  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_w_awvalid && !m_axi_w_awready |=> m_axi_w_awvalid
      && $stable({m_axi_w_awid, m_axi_w_awaddr, m_axi_w_awlen, m_axi_w_awsize, m_axi_w_awburst}))
  else $error("write manager: AW changed or dropped before awready");

  aw_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_w_awvalid |-> m_axi_w_awburst == INCR && m_axi_w_awsize == FULL_SIZE)
  else $error("write manager: burst %0d, size %0d", m_axi_w_awburst, m_axi_w_awsize);

  aw_4kb :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_w_awvalid |-> aw_end_offset <= 32'd4096)
  else $error("write manager: burst at %010h of %0d beats crosses 4 KB", m_axi_w_awaddr,
              m_axi_w_awlen + 1);

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_w_wvalid && !m_axi_w_wready |=> m_axi_w_wvalid
      && $stable({m_axi_w_wdata, m_axi_w_wstrb, m_axi_w_wlast}))
  else $error("write manager: W changed or dropped before wready");

  w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_w_wvalid |-> aw_waiting != 0 || m_axi_w_awvalid)
  else $error("write manager: wvalid for a burst whose address was not issued");

  w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_handshake && aw_waiting != 0 |-> m_axi_w_wlast == (w_beat == {1'b0, aw_len_front}))
  else $error("write manager: wlast %0d on beat %0d of a burst of awlen %0d", m_axi_w_wlast,
              w_beat, aw_len_front);

  w_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({m_axi_w_awvalid, m_axi_w_wvalid, m_axi_w_bready}))
  else $error("write manager: awvalid, wvalid or bready unknown");

  // REGISTER PORT
  reg [31:0] lite_aw_count;
  reg [31:0] lite_w_count;
  reg [31:0] lite_b_count;
  reg [31:0] lite_ar_count;
  reg [31:0] lite_r_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lite_aw_count <= '0;
      lite_w_count <= '0;
      lite_b_count <= '0;
      lite_ar_count <= '0;
      lite_r_count <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) lite_aw_count <= lite_aw_count + 1;
      if (s_axil_wvalid && s_axil_wready) lite_w_count <= lite_w_count + 1;
      if (s_axil_bvalid && s_axil_bready) lite_b_count <= lite_b_count + 1;
      if (s_axil_arvalid && s_axil_arready) lite_ar_count <= lite_ar_count + 1;
      if (s_axil_rvalid && s_axil_rready) lite_r_count <= lite_r_count + 1;
    end
  end

  lite_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("register port: B changed or dropped before bready");

  lite_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp}))
  else $error("register port: R changed or dropped before rready");

  lite_b_after_aw_w :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> lite_b_count < lite_aw_count && lite_b_count < lite_w_count)
  else $error("register port: bvalid before its address and data were accepted");

  lite_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid |-> lite_r_count < lite_ar_count)
  else $error("register port: rvalid before its address was accepted");

  lite_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s_axil_bvalid |-> s_axil_bresp == 2'b00) and (s_axil_rvalid |-> s_axil_rresp == 2'b00))
  else $error("register port: response other than OKAY");

  lite_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq}))
  else $error("register port: handshake or irq unknown");

  // RESET
  // No valid or ready leaves the block while rst_n is low, on any of its five ports.
  // A two-state random start can hold the synchronized reset asserted from time zero.
  // Its registers then see no reset edge and clear only at the first clock edge, so the
  // reset checks start at the second edge.
  bit after_first_edge = 1'b0;

  always @(posedge clk) after_first_edge <= 1'b1;

  reset_quiet :
  assert property (@(posedge clk)
    after_first_edge && !rst_n
      |-> !(s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready
      || s_axil_rvalid || m_axi_a_arvalid || m_axi_a_rready || m_axi_b_arvalid || m_axi_b_rready
      || m_axi_c_arvalid || m_axi_c_rready || m_axi_w_awvalid || m_axi_w_wvalid
      || m_axi_w_bready))
  else $error("a valid or ready output is high while rst_n is low");

endmodule

bind cm_top cm_axi_sva #(
    .LAYERS  (LAYERS),
    .ANTENNAS(ANTENNAS),
    .PRBS    (PRBS),
    .ALLOCS  (ALLOCS)
) u_axi_sva (
    .*
);
