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
# The reset tree is not buffered before placement, so recovery and removal at the
# asynchronous reset pins are left out until the layout has built it. Set
# TIME_RESET_PINS to 1 in the environment from placement on.
if {![info exists ::env(TIME_RESET_PINS)] || $::env(TIME_RESET_PINS) != 1} {
  set reset_pins [all_registers -async_pins]
  if {[llength $reset_pins] > 0} {
    set_false_path -to $reset_pins
  }
}
