# Lift the reset exception of cm_unit.sdc, so that recovery and removal at the
# asynchronous reset pins are timed and repaired from here on. A module with no
# asynchronous reset has no exception to lift.
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}
