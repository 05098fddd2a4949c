[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -I . cm_rst_stage.v cm_tpd_in.v cm_tpd_in_mutant.v cm_miter_tpd_in.sv --top cm_miter_tpd_in
prep -top cm_miter_tpd_in
flatten
memory_map
setundef -init -zero
opt_clean

[files]
@GOLD@/rtl/common/cm_rst_stage.v
@GOLD@/rtl/include/cm_defs.vh
@GOLD@/rtl/include/cm_tab.vh
@GOLD@/rtl/include/cm_tpd.vh
@GOLD@/rtl/tpd/cm_tpd_in.v
@GOLD@/formal/eqy/cm_miter_tpd_in.sv
cm_tpd_in_mutant.v @MUTANT@
