# CLOCK (ps, fF)
set clock_period 2500

create_clock -name clk -period $clock_period [get_ports clk]

# PORTS
# The delays of every port come from syn/budgets.tsv, as in synthesis. The flow reads
# this file from a copy in its results folder, so the table is found from CM_ROOT.
source [file join $::env(CM_ROOT) syn budgets.sdc]
set_port_budgets [file join $::env(CM_ROOT) syn budgets.tsv] clk clk
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# RESET
# The block's reset stage is timed from rst_in_n throughout. Recovery and removal at the
# pins of the tree that the stage drives are left out until placement has buffered it,
# and the clock tree step lifts this exception again (pnr/time_resets.tcl).
set reset_tree {}
foreach pin [all_registers -async_pins] {
  if {![string match *u_rst_stage* [get_full_name $pin]]} {
    lappend reset_tree $pin
  }
}
if {[llength $reset_tree] > 0} {
  set_false_path -to $reset_tree
}
