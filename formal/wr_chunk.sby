[tasks]
prove

[options]
timeout 290
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . cm_wr_burst.v cm_wr_pack.v cm_wr_chunk.v cm_formal_chunk.sv --top cm_formal_chunk
prep -top cm_formal_chunk
cutpoint cm_wr_pack
flatten
memory_map
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_wr.vh
../rtl/wr/cm_wr_burst.v
../rtl/wr/cm_wr_pack.v
../rtl/wr/cm_wr_chunk.v
cm_formal_chunk.sv
