[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
prove: read_slang -I . cm_rst_stage.v cm_skid.v cm_comb_wbuf.v cm_comb_mac.v cm_comb_scale.v cm_comb.v cm_formal_comb.sv --top cm_formal_comb
cover: read_slang -I . cm_rst_stage.v -D COVER cm_skid.v cm_comb_wbuf.v cm_comb_mac.v cm_comb_scale.v cm_comb.v cm_formal_comb.sv --top cm_formal_comb
prep -top cm_formal_comb
cutpoint cm_comb_mac cm_comb_scale
flatten
opt_clean

[files]
../rtl/common/cm_rst_stage.v
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_comb.vh
../rtl/common/cm_skid.v
../rtl/comb/cm_comb_wbuf.v
../rtl/comb/cm_comb_mac.v
../rtl/comb/cm_comb_scale.v
../rtl/comb/cm_comb.v
cm_formal_comb.sv
