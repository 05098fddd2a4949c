[tasks]
prove

[options]
timeout 290
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . cm_ctl_bank.v cm_formal_bank.sv --top cm_formal_bank
prep -top cm_formal_bank
flatten
opt_clean

[files]
../rtl/include/cm_ctl.vh
../rtl/ctl/cm_ctl_bank.v
cm_formal_bank.sv
