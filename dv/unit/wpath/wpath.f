+incdir+${CM_ROOT}/rtl/include
-F ${CM_ROOT}/rtl/common/files.f
-F ${CM_ROOT}/rtl/gram/files.f
-F ${CM_ROOT}/rtl/chol/files.f
-F ${CM_ROOT}/rtl/solve/files.f
${CM_ROOT}/dv/sva/cm_gram_sva.sv
${CM_ROOT}/dv/sva/cm_chol_sva.sv
${CM_ROOT}/dv/sva/cm_solve_sva.sv
${CM_ROOT}/dv/unit/wpath/wpath_bench.sv
${CM_ROOT}/dv/unit/wpath/tb_wpath.sv
