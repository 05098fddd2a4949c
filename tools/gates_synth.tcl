# The equivalence checker takes the inner stages as hints. They leave the netlist as it is.
rename synthesize synthesize_plain
proc synthesize {args} {
  synthesize_plain {*}$args -stages $::env(SYNTH_STAGES)
}

rename read_rtl read_rtl_plain
proc read_rtl {args} {
  set boxes {}
  if {[info exists ::env(SYNTH_BOXES)]} {
    foreach box $::env(SYNTH_BOXES) {
      lappend boxes -blackbox $box
    }
    # A box is named by its parameters, as the reference names it, since one module may
    # stand with several sets of them.
    if {[llength $boxes] > 0} {
      lappend boxes -boxes_by_parameters
    }
  }
  read_rtl_plain {*}$boxes {*}$args
}

source [file join [file dirname [info script]] synth.tcl]
