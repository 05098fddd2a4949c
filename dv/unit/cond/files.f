+incdir+${CM_ROOT}/rtl/include
-F ${CM_ROOT}/rtl/common/files.f
${CM_ROOT}/rtl/cond/cm_cond_scale.v
${CM_ROOT}/rtl/cond/cm_cond_sum.v
${CM_ROOT}/rtl/cond/cm_cond_psum.v
${CM_ROOT}/rtl/cond/cm_cond_fl.v
${CM_ROOT}/rtl/cond/cm_cond_norm.v
${CM_ROOT}/rtl/cond/cm_cond_racc.v
${CM_ROOT}/rtl/cond/cm_cond_vcol.v
${CM_ROOT}/rtl/cond/cm_cond_rpow.v
${CM_ROOT}/rtl/cond/cm_cond_res.v
${CM_ROOT}/dv/sva/cm_cond_sva.sv
${CM_ROOT}/dv/unit/cond/tb_cond.sv
