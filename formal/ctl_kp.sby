[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I . cm_ctl_sched.v cm_formal_kp.sv --top cm_formal_kp
cover: read_slang -D COVER -I . cm_ctl_sched.v cm_formal_kp.sv --top cm_formal_kp
prep -top cm_formal_kp
cutpoint w:u_sched.owner_q w:u_sched.symbols_q w:u_sched.updates_q w:u_sched.wseq_q w:u_sched.slot_number_q
flatten
memory_map
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_ctl.vh
../rtl/ctl/cm_ctl_sched.v
cm_formal_kp.sv
