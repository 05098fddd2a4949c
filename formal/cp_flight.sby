[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D HELP -I . cm_wr_pack.v cm_wr_sched.v cm_wr_burst.v cm_wr_img.v cm_formal_flight.sv --top cm_formal_flight
cover: read_slang -D COVER -I . cm_wr_pack.v cm_wr_sched.v cm_wr_burst.v cm_wr_img.v cm_formal_flight.sv --top cm_formal_flight
prep -top cm_formal_flight
cutpoint w:u_sched.s4_addr_q
flatten
memory_map
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_wr.vh
../rtl/wr/cm_wr_pack.v
../rtl/wr/cm_wr_sched.v
../rtl/wr/cm_wr_burst.v
../rtl/wr/cm_wr_img.v
cm_formal_flight.sv
