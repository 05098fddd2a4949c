[tasks]
prove

[options]
timeout 290
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang cm_wr_burst.v cm_formal_burst.sv --top cm_formal_burst
prep -top cm_formal_burst
flatten
opt_clean

[files]
../rtl/wr/cm_wr_burst.v
cm_formal_burst.sv
