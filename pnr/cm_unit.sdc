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
# Recovery and removal at the asynchronous reset pins are left out until placement has
# buffered the reset nets. The clock tree step lifts this exception again.
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}
