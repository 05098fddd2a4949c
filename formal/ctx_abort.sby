[tasks]
ack
ack_cover
done
done_cover
order

[options]
timeout 900
ack: mode prove
ack: depth 2
ack_cover: mode cover
ack_cover: depth 8
done: mode prove
done: depth 3
done_cover: mode cover
done_cover: depth 12
order: mode prove
order: depth 2

[engines]
ack: smtbmc yices
ack_cover: smtbmc yices
done: smtbmc yices
done_cover: smtbmc yices
order: smtbmc yices

[script]
ack: read_slang -I . -D ACK fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cm_ram_2p.v cm_wr_sum.v cm_wr_alloc.v cm_wr_ctx.v cm_formal_ctx.sv --top cm_formal_ctx
ack_cover: read_slang -I . -D ACK fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cm_ram_2p.v cm_wr_sum.v cm_wr_alloc.v cm_wr_ctx.v cm_formal_ctx.sv --top cm_formal_ctx
done: read_slang -I . -D DONE fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cm_ram_2p.v cm_wr_sum.v cm_wr_alloc.v cm_wr_ctx.v cm_formal_ctx.sv --top cm_formal_ctx
order: read_slang -I . -D OLDER fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cm_ram_2p.v cm_wr_sum.v cm_wr_alloc.v cm_wr_ctx.v cm_formal_ctx.sv --top cm_formal_ctx
done_cover: read_slang -I . -D DONE -D COVER fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cm_ram_2p.v cm_wr_sum.v cm_wr_alloc.v cm_wr_ctx.v cm_formal_ctx.sv --top cm_formal_ctx
prep -top cm_formal_ctx
ack: cutpoint w:u_ctx.done_ok
ack_cover: cutpoint w:u_ctx.done_ok
done: cutpoint w:u_ctx.u_sum.ram_rdata
done_cover: cutpoint w:u_ctx.u_sum.ram_rdata
order: cutpoint w:u_ctx.u_sum.ram_rdata
flatten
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
../rtl/wr/cm_wr_ctx.v
cm_formal_ctx.sv
