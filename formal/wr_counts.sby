[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
prove: read_slang -I . cm_wr_alloc.v cm_formal_counts.sv --top cm_formal_counts
cover: read_slang -D COVER -I . cm_wr_alloc.v cm_formal_counts.sv --top cm_formal_counts
prep -top cm_formal_counts
flatten
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_wr.vh
../rtl/wr/cm_wr_alloc.v
cm_formal_counts.sv
