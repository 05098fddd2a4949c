+incdir+${CM_ROOT}/rtl/include
-F ${CM_ROOT}/rtl/common/files.f
-F ${CM_ROOT}/rtl/ctl/files.f
-F ${CM_ROOT}/rtl/fetch/files.f
-F ${CM_ROOT}/rtl/cond/files.f
-F ${CM_ROOT}/rtl/gram/files.f
-F ${CM_ROOT}/rtl/chol/files.f
-F ${CM_ROOT}/rtl/solve/files.f
-F ${CM_ROOT}/rtl/comb/files.f
-F ${CM_ROOT}/rtl/tpd/files.f
-F ${CM_ROOT}/rtl/demap/files.f
-F ${CM_ROOT}/rtl/wr/files.f
${CM_ROOT}/rtl/top/cm_top.v
