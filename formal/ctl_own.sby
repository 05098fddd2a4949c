[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -I . cm_ctl_desc.v cm_ctl_valid.v cm_ctl_bank.v cm_formal_own.sv --top cm_formal_own
cover: read_slang -D COVER -I . cm_ctl_desc.v cm_ctl_valid.v cm_ctl_bank.v cm_formal_own.sv --top cm_formal_own
prep -top cm_formal_own
flatten
memory_map
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_ctl.vh
../rtl/include/cm_regs.vh
../rtl/ctl/cm_ctl_desc.v
../rtl/ctl/cm_ctl_valid.v
../rtl/ctl/cm_ctl_bank.v
cm_formal_own.sv
