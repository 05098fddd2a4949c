+incdir+${CM_ROOT}/rtl/include
-F ${CM_ROOT}/rtl/common/files.f
-F ${CM_ROOT}/rtl/cond/files.f
${CM_ROOT}/dv/sva/cm_cond_sva.sv
${CM_ROOT}/dv/unit/cond/tb_cond_set.sv
