[tasks]
prove
cover
deadline

[options]
timeout 900
prove: mode prove
prove: depth 4
deadline: mode prove
deadline: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
prove: read_slang -I . cm_ctl_bank.v cm_formal_bank.sv --top cm_formal_bank
deadline: read_slang -D DEADLINE -I . cm_ctl_bank.v cm_formal_bank.sv --top cm_formal_bank
cover: read_slang -D COVER -I . cm_ctl_bank.v cm_formal_bank.sv --top cm_formal_bank
prep -top cm_formal_bank
flatten
opt_clean

[files]
../rtl/include/cm_ctl.vh
../rtl/ctl/cm_ctl_bank.v
cm_formal_bank.sv
