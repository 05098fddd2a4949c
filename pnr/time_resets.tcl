# Placement has buffered the reset tree, so the exception of cm_unit.sdc is lifted here.
set reset_tree {}
foreach pin [all_registers -async_pins] {
  if {![string match *u_rst_stage* [get_full_name $pin]]} {
    lappend reset_tree $pin
  }
}
if {[llength $reset_tree] > 0} {
  unset_path_exceptions -to $reset_tree
}
