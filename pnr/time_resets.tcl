# Lift the reset exception of cm_unit.sdc, so that recovery and removal at the
# asynchronous reset pins are timed and repaired from here on.
unset_path_exceptions -to [all_registers -async_pins]
