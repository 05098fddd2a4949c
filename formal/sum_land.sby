[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D HELP -I . fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cm_ram_2p.v cm_wr_sum.v cm_wr_alloc.v cm_formal_land.sv --top cm_formal_land
cover: read_slang -D COVER -I . fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cm_ram_2p.v cm_wr_sum.v cm_wr_alloc.v cm_formal_land.sv --top cm_formal_land
prep -top cm_formal_land
cutpoint w:u_sum.ram_rdata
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
../rtl/common/macros/fakeregfile_32x46.v
../rtl/common/macros/fakeregfile_64x64.v
../rtl/common/macros/fakeregfile_128x64.v
../rtl/common/cm_ram_2p.v
../rtl/wr/cm_wr_sum.v
../rtl/wr/cm_wr_alloc.v
cm_formal_land.sv
