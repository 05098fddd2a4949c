[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang -D DTP_GAP=15 -I . cm_rst_stage.v cm_skid.v cm_demap_grid.v cm_demap_llr.v cm_demap_coef.v cm_demap_tp.v cm_formal_dtp.sv --top cm_formal_dtp
cover: read_slang -D DTP_GAP=15 -D COVER -I . cm_rst_stage.v cm_skid.v cm_demap_grid.v cm_demap_llr.v cm_demap_coef.v cm_demap_tp.v cm_formal_dtp.sv --top cm_formal_dtp
prep -top cm_formal_dtp
flatten
opt_clean

[files]
../rtl/common/cm_rst_stage.v
../rtl/include/cm_defs.vh
../rtl/include/cm_demap.vh
../rtl/common/cm_skid.v
../rtl/demap/cm_demap_grid.v
../rtl/demap/cm_demap_llr.v
../rtl/demap/cm_demap_coef.v
../rtl/demap/cm_demap_tp.v
cm_formal_dtp.sv
