[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -I . cm_fifo.v cm_wr_burst.v cm_wr_tp.v cm_wr_tp_mutant.v cm_miter_wr_tp.sv --top cm_miter_wr_tp
prep -top cm_miter_wr_tp
flatten
opt_clean

[files]
@GOLD@/rtl/include/cm_defs.vh
@GOLD@/rtl/include/cm_tab.vh
@GOLD@/rtl/include/cm_wr.vh
@GOLD@/rtl/common/cm_fifo.v
@GOLD@/rtl/wr/cm_wr_burst.v
@GOLD@/rtl/wr/cm_wr_tp.v
@GOLD@/formal/eqy/cm_miter_wr_tp.sv
cm_wr_tp_mutant.v @MUTANT@
