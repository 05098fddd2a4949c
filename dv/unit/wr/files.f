+incdir+${CM_ROOT}/rtl/include
-F ${CM_ROOT}/rtl/common/files.f
-F ${CM_ROOT}/rtl/wr/files.f
${CM_ROOT}/dv/sva/cm_wr_sva.sv
${CM_ROOT}/dv/unit/wr/wr_bench.sv
${CM_ROOT}/dv/unit/wr/tb_wr.sv
