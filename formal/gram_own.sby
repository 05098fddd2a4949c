[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -I . cm_rst_stage.v cm_fifo.v cm_gram_cell.v cm_gram.v cm_formal_gram.sv --top cm_formal_gram
cover: read_slang -D COVER -I . cm_rst_stage.v cm_fifo.v cm_gram_cell.v cm_gram.v cm_formal_gram.sv --top cm_formal_gram
prep -top cm_formal_gram
flatten
memory_map
opt_clean

[files]
../rtl/common/cm_rst_stage.v
../rtl/include/cm_defs.vh
../rtl/include/cm_gram.vh
../rtl/common/cm_fifo.v
../rtl/gram/cm_gram_cell.v
../rtl/gram/cm_gram.v
cm_formal_gram.sv
