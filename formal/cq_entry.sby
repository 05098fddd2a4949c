[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -I . cm_fifo.v cm_ctl_cq.v cm_wr_burst.v cm_wr_cqe.v cm_formal_cq.sv --top cm_formal_cq
cover: read_slang -I . -D COVER cm_fifo.v cm_ctl_cq.v cm_wr_burst.v cm_wr_cqe.v cm_formal_cq.sv --top cm_formal_cq
prep -top cm_formal_cq
flatten
memory_map
opt -fast
setundef -anyseq
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_ctl.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_wr.vh
../rtl/common/cm_fifo.v
../rtl/ctl/cm_ctl_cq.v
../rtl/wr/cm_wr_burst.v
../rtl/wr/cm_wr_cqe.v
cm_formal_cq.sv
