+incdir+${CM_ROOT}/rtl/include
-F ${CM_ROOT}/rtl/common/files.f
-F ${CM_ROOT}/rtl/tpd/files.f
${CM_ROOT}/dv/sva/cm_tpd_sva.sv
${CM_ROOT}/dv/unit/tpd/tb_tpd.sv
