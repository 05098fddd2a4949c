[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
prove: read_slang -D TPDRAIN_GAP=4 -I . cm_fifo.v cm_wr_burst.v cm_wr_tp.v cm_formal_tpdrain.sv --top cm_formal_tpdrain
cover: read_slang -D TPDRAIN_GAP=4 -D COVER -I . cm_fifo.v cm_wr_burst.v cm_wr_tp.v cm_formal_tpdrain.sv --top cm_formal_tpdrain
prep -top cm_formal_tpdrain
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
../rtl/common/cm_fifo.v
../rtl/wr/cm_wr_burst.v
../rtl/wr/cm_wr_tp.v
cm_formal_tpdrain.sv
