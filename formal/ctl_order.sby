[tasks]
search
order
cover

[options]
timeout 900
mode prove
search: depth 1
order: depth 1
cover: mode cover
cover: depth 24

[engines]
search: smtbmc bitwuzla
order: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
search: read_slang -D SEARCH -I . cm_ctl_sched.v cm_formal_order.sv --top cm_formal_order
order: read_slang -D ORDER -I . cm_ctl_sched.v cm_formal_order.sv --top cm_formal_order
cover: read_slang -D SEARCH -D COVER -I . cm_ctl_sched.v cm_formal_order.sv --top cm_formal_order
prep -top cm_formal_order
cutpoint w:u_sched.owner_q w:u_sched.layers_q w:u_sched.symbols_q w:u_sched.updates_q w:u_sched.wseq_q w:u_sched.slot_number_q
order: cutpoint w:u_sched.next_q
flatten
memory_map
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_ctl.vh
../rtl/ctl/cm_ctl_sched.v
cm_formal_order.sv
