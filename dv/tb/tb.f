+define+TB_RTL_RESET
-f ${CM_ROOT}/rtl/cm_top.f
+incdir+${CM_ROOT}/dv/tb
${CM_ROOT}/dv/sva/cm_axi_sva.sv
${CM_ROOT}/dv/sva/cm_reset_sva.sv
${CM_ROOT}/dv/sva/cm_ctl_sva.sv
${CM_ROOT}/dv/sva/cm_fetch_sva.sv
${CM_ROOT}/dv/sva/cm_cond_sva.sv
${CM_ROOT}/dv/sva/cm_gram_sva.sv
${CM_ROOT}/dv/sva/cm_chol_sva.sv
${CM_ROOT}/dv/sva/cm_solve_sva.sv
${CM_ROOT}/dv/sva/cm_comb_sva.sv
${CM_ROOT}/dv/sva/cm_demap_sva.sv
${CM_ROOT}/dv/sva/cm_tpd_sva.sv
${CM_ROOT}/dv/sva/cm_wr_sva.sv
${CM_ROOT}/dv/sva/cm_formal_sva.sv
${CM_ROOT}/dv/tb/tb_pkg.sv
${CM_ROOT}/dv/sva/cm_slot_sva.sv
${CM_ROOT}/dv/sva/cm_port_reset_sva.sv
${CM_ROOT}/dv/tb/tb_axi_rd_sub.sv
${CM_ROOT}/dv/tb/tb_axi_wr_sub.sv
${CM_ROOT}/dv/tb/tb_host.sv
${CM_ROOT}/dv/tb/tb_top.sv
