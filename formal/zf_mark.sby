[tasks]
prove

[options]
timeout 900
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . cm_wr_alloc.v cm_formal_alloc.sv --top cm_formal_alloc
prep -top cm_formal_alloc
flatten
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_wr.vh
../rtl/wr/cm_wr_alloc.v
cm_formal_alloc.sv
