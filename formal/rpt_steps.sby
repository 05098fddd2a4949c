[tasks]
prove
order

[options]
timeout 900
prove: mode prove
prove: depth 2
order: mode prove
order: depth 1

[engines]
smtbmc yices

[script]
prove: read_slang -I . cm_wr_burst.v cm_wr_rpt.v cm_formal_rpt.sv --top cm_formal_rpt
order: read_slang -I . -D ORDER cm_wr_burst.v cm_wr_rpt.v cm_formal_rpt.sv --top cm_formal_rpt
prep -top cm_formal_rpt
flatten
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_wr.vh
../rtl/wr/cm_wr_burst.v
../rtl/wr/cm_wr_rpt.v
cm_formal_rpt.sv
