[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
prove: read_slang -I . cm_fifo.v cm_ram_2p.v cm_cond_scale.v cm_cond_p2.v cm_formal_cond_counts.sv --top cm_formal_cond_counts
cover: read_slang -D COVER -I . cm_fifo.v cm_ram_2p.v cm_cond_scale.v cm_cond_p2.v cm_formal_cond_counts.sv --top cm_formal_cond_counts
prep -top cm_formal_cond_counts
flatten
memory_map
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_cond.vh
../rtl/common/cm_fifo.v
../rtl/common/cm_ram_2p.v
../rtl/cond/cm_cond_scale.v
../rtl/cond/cm_cond_p2.v
cm_formal_cond_counts.sv
