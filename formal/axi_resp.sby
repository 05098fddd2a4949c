[tasks]
drain

[options]
timeout 900
drain: mode prove
drain: depth 14

[engines]
drain: smtbmc yices

[script]
drain: read_slang -I . cm_fifo.v cm_wr_axi.v cm_formal_bresp.sv --top cm_formal_bresp
prep -top cm_formal_bresp
flatten
memory_map
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_wr.vh
../rtl/common/cm_fifo.v
../rtl/wr/cm_wr_axi.v
cm_formal_bresp.sv
