[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
prove: read_slang -I . fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cm_ram_2p.v cm_wr_sum.v cm_wr_alloc.v cm_wr_ctx.v cm_ctl_bank.v cm_formal_chain.sv --top cm_formal_chain
cover: read_slang -I . -D COVER fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cm_ram_2p.v cm_wr_sum.v cm_wr_alloc.v cm_wr_ctx.v cm_ctl_bank.v cm_formal_chain.sv --top cm_formal_chain
prep -top cm_formal_chain
cutpoint w:u_ctx.done_ok
flatten
setundef -anyseq
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_wr.vh
../rtl/include/cm_ctl.vh
../rtl/common/macros/fakeregfile_32x46.v
../rtl/common/macros/fakeregfile_64x64.v
../rtl/common/macros/fakeregfile_128x64.v
../rtl/common/cm_ram_2p.v
../rtl/wr/cm_wr_sum.v
../rtl/wr/cm_wr_alloc.v
../rtl/wr/cm_wr_ctx.v
../rtl/ctl/cm_ctl_bank.v
cm_formal_chain.sv
