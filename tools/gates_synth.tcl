# The project's synthesis script, with the inner stages of the run written to
# SYNTH_STAGES. The equivalence checker takes them as hints; they leave the netlist as
# it is.
rename synthesize synthesize_plain
proc synthesize {args} {
  synthesize_plain {*}$args -stages $::env(SYNTH_STAGES)
}
source [file join [file dirname [info script]] synth.tcl]
