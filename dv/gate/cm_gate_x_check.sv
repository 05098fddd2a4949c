module cm_gate_x_check (
    input wire clk,
    input wire rst_n,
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
    input wire m_axi_w_bready,
    input wire irq
);

  localparam integer COUNT = 15;
  localparam integer PRINT_LIMIT = 20;

  wire [COUNT-1:0] controls = {
    s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
    m_axi_a_arvalid, m_axi_a_rready, m_axi_b_arvalid, m_axi_b_rready, m_axi_c_arvalid,
    m_axi_c_rready, m_axi_w_awvalid, m_axi_w_wvalid, m_axi_w_bready, irq
  };

  string names[COUNT] = '{
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
    "m_axi_a_arvalid", "m_axi_a_rready", "m_axi_b_arvalid", "m_axi_b_rready",
    "m_axi_c_arvalid", "m_axi_c_rready", "m_axi_w_awvalid", "m_axi_w_wvalid",
    "m_axi_w_bready", "irq"
  };

  bit reset_seen;
  longint unsigned edges_checked;
  longint unsigned edges_unknown;
  longint unsigned first_edge_time;

  always @(negedge rst_n) reset_seen = 1'b1;

  // The netlist's flip-flops change in the same time step as the edge, so the outputs
  // are read as sampled ahead of it.
  always @(posedge clk) begin
    if (reset_seen && $sampled(rst_n) === 1'b1) begin
      if (edges_checked == 0) first_edge_time = $time;
      edges_checked++;
      if ($isunknown($sampled(controls))) begin
        edges_unknown++;
        if (edges_unknown <= PRINT_LIMIT) begin
          for (int i = 0; i < COUNT; i++) begin
            if ($isunknown($sampled(controls[COUNT-1-i])))
              $display("XCHECK %0t: %s is unknown", $time, names[i]);
          end
        end
      end
    end
  end

  final begin
    $display("XCHECK first edge after reset at %0t", first_edge_time);
    $display("XCHECK %0d edges checked, %0d with an unknown control output", edges_checked,
             edges_unknown);
  end

endmodule

bind cm_top cm_gate_x_check u_gate_x_check (.*);
