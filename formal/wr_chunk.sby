[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
prove: read_slang -I . cm_wr_burst.v cm_wr_pack.v cm_wr_sched.v cm_wr_img.v cm_wr_chunk.v cm_formal_chunk.sv --top cm_formal_chunk
cover: read_slang -D COVER -I . cm_wr_burst.v cm_wr_pack.v cm_wr_sched.v cm_wr_img.v cm_wr_chunk.v cm_formal_chunk.sv --top cm_formal_chunk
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
../rtl/wr/cm_wr_sched.v
../rtl/wr/cm_wr_img.v
../rtl/wr/cm_wr_chunk.v
cm_formal_chunk.sv
