[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I . cm_fifo.v cm_wr_burst.v cm_wr_tp.v cm_formal_tpaddr.sv --top cm_formal_tpaddr
cover: read_slang -D COVER -I . cm_fifo.v cm_wr_burst.v cm_wr_tp.v cm_formal_tpaddr.sv --top cm_formal_tpaddr
prep -top cm_formal_tpaddr
flatten
peepopt
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_wr.vh
../rtl/common/cm_fifo.v
../rtl/wr/cm_wr_burst.v
../rtl/wr/cm_wr_tp.v
cm_formal_tpaddr.sv
