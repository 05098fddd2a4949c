[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -I . cm_ram_2p.v cm_cond_hbuf.v cm_cond_hbuf_mutant.v cm_miter_hbuf.sv --top cm_miter_hbuf
prep -top cm_miter_hbuf
flatten
memory_map
setundef -init -zero
opt_clean

[files]
@GOLD@/rtl/common/cm_ram_2p.v
@GOLD@/rtl/cond/cm_cond_hbuf.v
@GOLD@/formal/eqy/cm_miter_hbuf.sv
cm_cond_hbuf_mutant.v @MUTANT@
