[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -I . cm_comb_wbuf.v cm_comb_wbuf_mutant.v cm_miter_wbuf.sv --top cm_miter_wbuf
prep -top cm_miter_wbuf
flatten
memory_map
setundef -init -zero
opt_clean

[files]
@GOLD@/rtl/include/cm_defs.vh
@GOLD@/rtl/comb/cm_comb_wbuf.v
@GOLD@/formal/eqy/cm_miter_wbuf.sv
cm_comb_wbuf_mutant.v @MUTANT@
