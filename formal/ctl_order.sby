[tasks]
prove
pdr

[options]
timeout 900
mode prove
prove: depth 1

[engines]
prove: smtbmc bitwuzla
pdr: abc pdr

[script]
read_slang -I . cm_ctl_sched.v cm_formal_order.sv --top cm_formal_order
prep -top cm_formal_order
cutpoint w:u_sched.owner_q w:u_sched.layers_q w:u_sched.symbols_q w:u_sched.updates_q w:u_sched.wseq_q w:u_sched.slot_number_q
flatten
memory_map
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_ctl.vh
../rtl/ctl/cm_ctl_sched.v
cm_formal_order.sv
