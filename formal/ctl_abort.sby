[tasks]
prove

[options]
timeout 900
mode prove

[engines]
abc pdr

[script]
read_slang -I . cm_ctl_sched.v cm_ctl_bank.v cm_formal_ctl.sv --top cm_formal_ctl
prep -top cm_formal_ctl
flatten
memory_map
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_ctl.vh
../rtl/ctl/cm_ctl_sched.v
../rtl/ctl/cm_ctl_bank.v
cm_formal_ctl.sv
