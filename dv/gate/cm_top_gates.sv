module cm_top #(
    parameter integer LAYERS = 16,
    parameter integer ANTENNAS = 64,
    parameter integer PRBS = 273,
    parameter integer ALLOCS = 24
) (
    input wire clk,
    input wire rst_n,

    // AXI4-LITE SUBORDINATE
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // READ MANAGER A
    output wire [        4:0] m_axi_a_arid,
    output wire [       39:0] m_axi_a_araddr,
    output wire [        7:0] m_axi_a_arlen,
    output wire [        2:0] m_axi_a_arsize,
    output wire [        1:0] m_axi_a_arburst,
    output wire               m_axi_a_arvalid,
    input  wire               m_axi_a_arready,
    input  wire [        4:0] m_axi_a_rid,
    input  wire [8*ANTENNAS-1:0] m_axi_a_rdata,
    input  wire [        1:0] m_axi_a_rresp,
    input  wire               m_axi_a_rlast,
    input  wire               m_axi_a_rvalid,
    output wire               m_axi_a_rready,

    // READ MANAGER B
    output wire [        4:0] m_axi_b_arid,
    output wire [       39:0] m_axi_b_araddr,
    output wire [        7:0] m_axi_b_arlen,
    output wire [        2:0] m_axi_b_arsize,
    output wire [        1:0] m_axi_b_arburst,
    output wire               m_axi_b_arvalid,
    input  wire               m_axi_b_arready,
    input  wire [        4:0] m_axi_b_rid,
    input  wire [8*ANTENNAS-1:0] m_axi_b_rdata,
    input  wire [        1:0] m_axi_b_rresp,
    input  wire               m_axi_b_rlast,
    input  wire               m_axi_b_rvalid,
    output wire               m_axi_b_rready,

    // READ MANAGER C
    output wire [        4:0] m_axi_c_arid,
    output wire [       39:0] m_axi_c_araddr,
    output wire [        7:0] m_axi_c_arlen,
    output wire [        2:0] m_axi_c_arsize,
    output wire [        1:0] m_axi_c_arburst,
    output wire               m_axi_c_arvalid,
    input  wire               m_axi_c_arready,
    input  wire [        4:0] m_axi_c_rid,
    input  wire [8*ANTENNAS-1:0] m_axi_c_rdata,
    input  wire [        1:0] m_axi_c_rresp,
    input  wire               m_axi_c_rlast,
    input  wire               m_axi_c_rvalid,
    output wire               m_axi_c_rready,

    // WRITE MANAGER
    output wire [          3:0] m_axi_w_awid,
    output wire [         39:0] m_axi_w_awaddr,
    output wire [          7:0] m_axi_w_awlen,
    output wire [          2:0] m_axi_w_awsize,
    output wire [          1:0] m_axi_w_awburst,
    output wire                 m_axi_w_awvalid,
    input  wire                 m_axi_w_awready,
    output wire [8*ANTENNAS-1:0] m_axi_w_wdata,
    output wire [  ANTENNAS-1:0] m_axi_w_wstrb,
    output wire                 m_axi_w_wlast,
    output wire                 m_axi_w_wvalid,
    input  wire                 m_axi_w_wready,
    input  wire [          3:0] m_axi_w_bid,
    input  wire [          1:0] m_axi_w_bresp,
    input  wire                 m_axi_w_bvalid,
    output wire                 m_axi_w_bready,

    output wire irq
);

  cm_top_netlist u_netlist (.*);

endmodule
