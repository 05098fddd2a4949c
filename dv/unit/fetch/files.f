+incdir+${CM_ROOT}/rtl/include
-F ${CM_ROOT}/rtl/common/files.f
-F ${CM_ROOT}/rtl/fetch/files.f
${CM_ROOT}/dv/sva/cm_fetch_sva.sv
${CM_ROOT}/dv/unit/fetch/fetch_bench.sv
${CM_ROOT}/dv/unit/fetch/tb_fetch.sv
