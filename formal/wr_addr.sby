[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I . cm_wr_pack.v cm_wr_sched.v cm_formal_addr.sv --top cm_formal_addr
cover: read_slang -D COVER -I . cm_wr_pack.v cm_wr_sched.v cm_formal_addr.sv --top cm_formal_addr
prep -top cm_formal_addr
flatten
peepopt
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_wr.vh
../rtl/wr/cm_wr_pack.v
../rtl/wr/cm_wr_sched.v
cm_formal_addr.sv
