[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 80

[engines]
smtbmc yices

[script]
prove: read_slang -I . cm_cond_seed.v cm_cond_rsqrt.v cm_cond_rx.v cm_formal_slots.sv --top cm_formal_slots
cover: read_slang -D COVER -I . cm_cond_seed.v cm_cond_rsqrt.v cm_cond_rx.v cm_formal_slots.sv --top cm_formal_slots
prep -top cm_formal_slots
flatten
memory_map
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_cond.vh
../rtl/cond/cm_cond_seed.v
../rtl/cond/cm_cond_rsqrt.v
../rtl/cond/cm_cond_rx.v
cm_formal_slots.sv
