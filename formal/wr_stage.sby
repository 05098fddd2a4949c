[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I . cm_wr_stage.v cm_formal_stage.sv --top cm_formal_stage
cover: read_slang -D COVER -I . cm_wr_stage.v cm_formal_stage.sv --top cm_formal_stage
prep -top cm_formal_stage
flatten
memory_map
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_wr.vh
../rtl/wr/cm_wr_stage.v
cm_formal_stage.sv
