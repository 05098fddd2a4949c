proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# FILE LISTS
# Reads a list as the simulators do: -f and -F nest, +incdir+ adds include folders,
# ${NAME} comes from the environment. Lists named in SYNTH_SKIP_LISTS are passed over.
proc expand_list {path relative skip} {
  global include_dirs
  set sources {}
  if {[lsearch -exact $skip [file normalize $path]] >= 0} {
    return $sources
  }
  set handle [open $path r]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      lappend words $word
    }
  }
  close $handle
  set base [file dirname $path]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [regsub -all {\$\{([A-Za-z_0-9]+)\}} [lindex $words $i] {$::env(\1)}]
    set word [subst -nocommands -nobackslashes $word]
    if {$word eq "-f" || $word eq "-F"} {
      incr i
      set name [subst -nocommands -nobackslashes \
          [regsub -all {\$\{([A-Za-z_0-9]+)\}} [lindex $words $i] {$::env(\1)}]]
      if {$word eq "-F" && [file pathtype $name] eq "relative"} {
        set name [file join $base $name]
      }
      set sources [concat $sources [expand_list $name [expr {$word eq "-F"}] $skip]]
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} {
          lappend include_dirs $dir
        }
      }
    } else {
      if {$relative && [file pathtype $word] eq "relative"} {
        set word [file join $base $word]
      }
      lappend sources $word
    }
  }
  return $sources
}

# Parameters that the top module declares, so that one list serves every unit
proc module_parameters {top sources} {
  foreach source $sources {
    set handle [open $source r]
    set text [read $handle]
    close $handle
    if {[regexp "module\\s+$top\\s*#\\s*\\((.*?)\\)\\s*\\(" $text -> header]} {
      return [regexp -all -inline -- {parameter\s+(?:integer\s+)?([A-Za-z_0-9]+)} $header]
    }
  }
  return {}
}

set top [env_or SYNTH_TOP cm_top]
set out [env_or SYNTH_OUT build/syn]
set units [env_or SYNTH_UNITS {}]
set include_dirs {}
set skip {}
foreach name [env_or SYNTH_SKIP_LISTS {}] {
  lappend skip [file normalize $name]
}
set sources [expand_list [env_or SYNTH_FILE_LIST rtl/cm_top.f] 0 $skip]
file mkdir $out

# LIBRARIES
# The first library sets the units, so the cells go ahead of the macros.
set_thread_count [env_or SYNTH_THREADS 4]
read_liberty [env_or SYNTH_LIBS {}]
set dont_use [env_or SYNTH_DONT_USE {}]
if {$dont_use ne ""} {
  set_dont_use $dont_use
}

# DESIGN
set read_options [list -top $top]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
foreach param [env_or SYNTH_PARAMS {}] {
  if {[lsearch -exact [module_parameters $top $sources] [lindex [split $param =] 0]] >= 0} {
    lappend read_options -parameter $param
  }
}
set_memory_limit [env_or SYNTH_MEMORY_MAX_BITS 4096]
set keep [env_or SYNTH_KEEP {}]
if {$keep ne ""} {
  set_keep_hierarchy {*}$keep
}
read_rtl {*}$read_options {*}$sources
set_design_rules -same_polarity
link_design $top
read_sdc [env_or SYNTH_SDC syn/cm_top.sdc]

synthesize -effort [env_or SYNTH_EFFORT medium]
write_netlist $out/$top.v

# REPORTS
puts "=== RESULTS"
report_results
puts "=== MEMORIES"
report_memories
puts "=== CELLS"
report_cell_usage
# Four paths of each kind (register or port to register or port), so that the paths
# at the ports, which the budget table bounds, show beside the internal ones
puts "=== ESTIMATE"
report_estimate -path_count 4

puts "=== WORST PATHS"
report_checks -path_count 5 -format end
report_checks

# Per unit: cells, area, registers and macros of each kept unit, and the worst setup
# slack at the data pins of its registers and macros. These slacks take ideal clocks and
# wires by fan-out before any repair; the closing note of the run gives the estimate.
set end_slack [dict create]
set end_worst [dict create]
set end_pins [all_registers -data_pins]
foreach macro [get_cells -quiet -filter "is_macro == 1" *] {
  set end_pins [concat $end_pins [get_pins -quiet -of_objects $macro -filter "direction == input"]]
}
foreach pin $end_pins {
  set name [get_full_name $pin]
  set unit [lindex [split $name /] 0]
  set slack [get_property $pin slack_max]
  if {![dict exists $end_slack $unit] || $slack < [dict get $end_slack $unit]} {
    dict set end_slack $unit $slack
    dict set end_worst $unit $pin
  }
}

set table [open $out/units.tsv w]
puts $table "unit\tcells\tarea_um2\tregisters\tmacros\tmacro_area_um2\tideal_slack_ps"
if {$units eq ""} {
  set units [list $top]
}
foreach unit $units {
  if {$unit eq $top} {
    set cells [get_cells -quiet *]
    dict set end_slack $unit [worst_slack -max]
  } else {
    set cells [get_cells -quiet $unit/*]
  }
  set count 0
  set area 0.0
  set registers 0
  set macros 0
  set macro_area 0.0
  foreach cell $cells {
    set cell_area [get_property $cell area]
    if {$cell_area eq ""} {
      set cell_area 0.0
    }
    incr count
    set area [expr {$area + $cell_area}]
    if {[get_property $cell is_macro]} {
      incr macros
      set macro_area [expr {$macro_area + $cell_area}]
    } elseif {[string match DFF* [get_property $cell ref_name]]} {
      incr registers
    }
  }
  set slack none
  if {[dict exists $end_slack $unit] && [dict get $end_slack $unit] < 1e29} {
    set slack [format %.0f [dict get $end_slack $unit]]
  }
  puts $table [format "%s\t%d\t%.0f\t%d\t%d\t%.0f\t%s" \
      $unit $count $area $registers $macros $macro_area $slack]
  puts "=== UNIT $unit"
  if {[dict exists $end_worst $unit]} {
    report_checks -to [dict get $end_worst $unit]
  }
}
close $table
