[tasks]
prove
cover
restart

[options]
timeout 900
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 60
restart: mode bmc
restart: depth 80

[engines]
prove: abc pdr
cover: smtbmc yices
restart: abc bmc3

[script]
prove: read_slang -I . cm_cond_scale.v cm_cond_sum.v cm_cond_psum.v cm_cond_fl.v cm_cond_norm.v cm_cond_p1.v cm_formal_rcopy.sv --top cm_formal_rcopy
cover: read_slang -D COVER -I . cm_cond_scale.v cm_cond_sum.v cm_cond_psum.v cm_cond_fl.v cm_cond_norm.v cm_cond_p1.v cm_formal_rcopy.sv --top cm_formal_rcopy
restart: read_slang -D REAL_RES -I . cm_ram_2p.v cm_recip.v cm_cond_scale.v cm_cond_sum.v cm_cond_psum.v cm_cond_fl.v cm_cond_racc.v cm_cond_rpow.v cm_cond_vcol.v cm_cond_res.v cm_cond_norm.v cm_cond_p1.v cm_formal_rcopy.sv --top cm_formal_rcopy
prep -top cm_formal_rcopy
flatten
memory_map
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_cond.vh
../rtl/include/cm_seed_tab.vh
../rtl/cond/cm_cond_scale.v
../rtl/cond/cm_cond_sum.v
../rtl/cond/cm_cond_psum.v
../rtl/cond/cm_cond_fl.v
../rtl/cond/cm_cond_norm.v
../rtl/cond/cm_cond_p1.v
../rtl/common/cm_ram_2p.v
../rtl/common/cm_recip.v
../rtl/cond/cm_cond_racc.v
../rtl/cond/cm_cond_rpow.v
../rtl/cond/cm_cond_vcol.v
../rtl/cond/cm_cond_res.v
cm_formal_rcopy.sv
