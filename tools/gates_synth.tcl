# The project's synthesis script, with the inner stages of the run written to
# SYNTH_STAGES. The equivalence checker takes them as hints; they leave the netlist as
# it is. Modules named in SYNTH_BOXES are read as black boxes, so that a unit's own
# logic can be proved apart from its submodules. Such a box is named by its parameters,
# as the reference names it, since one module may stand with several sets of them.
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
    if {[llength $boxes] > 0} {
      lappend boxes -boxes_by_parameters
    }
  }
  read_rtl_plain {*}$boxes {*}$args
}

source [file join [file dirname [info script]] synth.tcl]
