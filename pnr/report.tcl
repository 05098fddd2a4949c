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

# RESET TREE
# Every asynchronous reset pin must be driven from the block's stage flop through buffers
# and inverters alone, and the stage flop from the rst_in_n port, and each must be timed
# for recovery and removal. A pin held by a tie cell is not a reset.
proc reset_source {iterm} {
  set net [$iterm getNet]
  while {1} {
    if {$net eq "NULL"} {
      return unconnected
    }
    foreach bterm [$net getBTerms] {
      if {[$bterm getIoType] eq "INPUT"} {
        return "port [$bterm getName]"
      }
    }
    set driver ""
    foreach candidate [$net getITerms] {
      if {[$candidate isOutputSignal]} {
        set driver $candidate
      }
    }
    if {$driver eq ""} {
      return undriven
    }
    set inst [$driver getInst]
    set master [[$inst getMaster] getName]
    if {[string match *u_rst_stage* [$inst getName]]} {
      return stage
    }
    if {[string match TIE* $master]} {
      return tie
    }
    if {![regexp {^(BUF|HB|INV|CKINV)} $master]} {
      return "cell $master ([$inst getName])"
    }
    set net NULL
    foreach input [$inst getITerms] {
      if {[$input isInputSignal]} {
        set net [$input getNet]
      }
    }
  }
}

set stage_pins 0
set tree_pins 0
set reset_faults {}
set reset_worst [dict create max 1e30 min 1e30]
foreach pin [all_registers -async_pins] {
  set name [get_full_name $pin]
  set iterm [sta::sta_to_db_pin $pin]
  set source [reset_source $iterm]
  if {$source eq "tie"} {
    continue
  }
  set is_stage [string match *u_rst_stage* $name]
  if {$is_stage && $source ne "port rst_in_n"} {
    lappend reset_faults "$name: stage flop driven from $source"
  } elseif {!$is_stage && $source ne "stage"} {
    lappend reset_faults "$name: driven from $source"
  }
  foreach check {max min} {
    set slack [get_property $pin slack_$check]
    if {$slack eq "" || $slack eq "INF" || abs($slack) > 1e29} {
      lappend reset_faults "$name: no [expr {$check eq "max" ? "recovery" : "removal"}] check"
    } elseif {$slack < [dict get $reset_worst $check]} {
      dict set reset_worst $check $slack
    }
  }
  if {$is_stage} {
    incr stage_pins
  } else {
    incr tree_pins
  }
}
if {$stage_pins != 1} {
  lappend reset_faults "$stage_pins stage flops, where one was expected"
}
puts [format "reset tree: %d stage pin, %d pins behind it, worst slack %.1f ps recovery, %.1f ps removal" \
    $stage_pins $tree_pins [dict get $reset_worst max] [dict get $reset_worst min]]
if {[llength $reset_faults] > 0} {
  foreach fault [lrange $reset_faults 0 19] {
    puts "reset fault: $fault"
  }
  error "[llength $reset_faults] reset pins fail the reset tree check"
}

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
