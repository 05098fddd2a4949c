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
prove: read_slang -I . cm_fifo.v cm_ram_2p.v cm_cond_scale.v cm_cond_hbuf.v cm_cond_p2.v cm_formal_hbuf.sv --top cm_formal_hbuf
cover: read_slang -D COVER -I . cm_fifo.v cm_ram_2p.v cm_cond_scale.v cm_cond_hbuf.v cm_cond_p2.v cm_formal_hbuf.sv --top cm_formal_hbuf
prep -top cm_formal_hbuf
cutpoint cm_cond_scale cm_ram_2p
flatten
memory_map
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_cond.vh
../rtl/common/cm_fifo.v
../rtl/common/cm_ram_2p.v
../rtl/cond/cm_cond_scale.v
../rtl/cond/cm_cond_hbuf.v
../rtl/cond/cm_cond_p2.v
cm_formal_hbuf.sv
