[tasks]
prove

[options]
timeout 900
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cm_ram_2p.v cm_wr_sum.v cm_formal_sum.sv --top cm_formal_sum
prep -top cm_formal_sum
flatten
memory_map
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
cm_formal_sum.sv
