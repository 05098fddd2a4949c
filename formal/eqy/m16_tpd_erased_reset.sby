# M16: the reset value of the erased flags of the deprecoder input. The first PRB of an
# allocation writes each flag without reading it, and the sequencer reads the flags only
# after the last PRB, so the two copies are compared from reset with each flag qualified.

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -I . cm_tpd_in.v cm_tpd_in_mutant.v cm_miter_tpd_in.sv --top cm_miter_tpd_in
prep -top cm_miter_tpd_in
flatten
memory_map
setundef -init -zero
opt_clean

[files]
@GOLD@/rtl/include/cm_defs.vh
@GOLD@/rtl/include/cm_tab.vh
@GOLD@/rtl/include/cm_tpd.vh
@GOLD@/rtl/tpd/cm_tpd_in.v
@GOLD@/formal/eqy/cm_miter_tpd_in.sv
cm_tpd_in_mutant.v @MUTANT@
