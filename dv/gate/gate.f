+incdir+${CM_ROOT}/rtl/include
+incdir+${CM_ROOT}/dv/tb
${GATE_NETLIST}
-F ${CM_ROOT}/rtl/common/macros/files.f
${CM_ROOT}/dv/gate/cm_top_gates.sv
${CM_ROOT}/dv/gate/cm_gate_x_check.sv
${CM_ROOT}/dv/sva/cm_axi_sva.sv
${CM_ROOT}/dv/tb/tb_pkg.sv
${CM_ROOT}/dv/sva/cm_slot_sva.sv
${CM_ROOT}/dv/sva/cm_port_reset_sva.sv
${CM_ROOT}/dv/tb/tb_axi_rd_sub.sv
${CM_ROOT}/dv/tb/tb_axi_wr_sub.sv
${CM_ROOT}/dv/tb/tb_host.sv
${CM_ROOT}/dv/tb/tb_top.sv
