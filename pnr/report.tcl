source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set out $::env(PNR_REPORT)

# CELLS AND AREA
# Fillers, decaps and taps carry no logic and are left out of both figures.
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  if {[string match DECAP* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
}

# UNROUTED NETS
# A signal net with two or more pins and no wire has not been routed.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "unrouted net [$net getName]"
    }
  }
}

# ROUTER DRC
# The router writes one "violation type" entry per violation left after its last pass.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  error "no router DRC report at $drc_file"
}
set handle [open $drc_file r]
set drc [regexp -all -line {^\s*violation type} [read $handle]]
close $handle

# SLACK PER CORNER
set figures [list $cells [format %.1f $area] $unrouted $drc]
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    lappend figures [format %.1f [worst_slack -corner $corner -$check]]
  }
}

# FAILING PATHS
set paths $::env(PNR_PATHS)
file delete $paths
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    report_checks -corner $corner -path_delay $check -group_path_count 10 -endpoint_path_count 1 \
      -slack_max 0.0 -digits 1 -fields {input_pin} >> $paths
  }
}

set table [open $out w]
puts $table [join $figures "\t"]
close $table
