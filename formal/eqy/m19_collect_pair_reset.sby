[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -I . cm_rsqrt.v cm_chol_mul.v cm_chol_collect.v cm_chol_collect_mutant.v cm_miter_collect.sv --top cm_miter_collect
prep -top cm_miter_collect
flatten
memory_map
setundef -init -zero
opt
opt_clean

[files]
@GOLD@/rtl/include/cm_chol.vh
@GOLD@/rtl/include/cm_seed_tab.vh
@GOLD@/rtl/common/cm_rsqrt.v
@GOLD@/rtl/chol/cm_chol_collect.v
@GOLD@/rtl/chol/cm_chol_mul.v
@GOLD@/formal/eqy/cm_miter_collect.sv
cm_chol_collect_mutant.v @MUTANT@
