# CLOCK (ps, fF)
set clock_period 2500

create_clock -name clk -period $clock_period [get_ports clk]

# PORTS
# The delays of every port come from syn/budgets.tsv (syn/README.rst, Constraints).
source [file join $::env(CM_ROOT) syn budgets.sdc]
set_port_budgets [file join $::env(CM_ROOT) syn budgets.tsv] clk clk
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# RESET
# The reset trees are not buffered before placement, so recovery and removal at the
# pins that a reset stage or the top's synchronizer drives are left out. The stage flop
# of each block is timed from its rst_in_n, which the synchronizer drives at the top.
set reset_tree {}
foreach pin [all_registers -async_pins] {
  if {![string match *u_rst_stage* [get_full_name $pin]]} {
    lappend reset_tree $pin
  }
}
if {[llength $reset_tree] > 0} {
  set_false_path -to $reset_tree
}
