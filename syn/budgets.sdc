# PORT BUDGETS
# Every port but the clock takes the delays of one row of the budget table: a row of the
# block that names the port, else the first row of the block whose glob matches it, else
# the same search among the rows of block *. syn/check_budgets.py ranks the rows alike.
proc read_port_budgets {table design} {
  set handle [open $table r]
  set lines [split [read $handle] "\n"]
  close $handle
  set own {}
  set shared {}
  set number 1
  foreach line [lrange $lines 1 end] {
    incr number
    if {[regexp {^(#.*)?\s*$} $line]} {
      continue
    }
    set fields [split $line "\t"]
    lassign $fields block port direction max min
    if {[llength $fields] < 5 || $direction ni {in out} || ![string is integer -strict $max]
        || ![string is integer -strict $min]} {
      error "$table:$number: the row cannot be read"
    }
    if {$block eq $design} {
      lappend own [list $port $direction $max $min]
    } elseif {$block eq "*"} {
      lappend shared [list $port $direction $max $min]
    }
  }
  return [list $own $shared]
}

proc port_budget {tiers name direction} {
  foreach rows $tiers {
    foreach row $rows {
      if {[lindex $row 1] eq $direction && [lindex $row 0] eq $name} {
        return [lrange $row 2 3]
      }
    }
    foreach row $rows {
      if {[lindex $row 1] eq $direction && [string match [lindex $row 0] $name]} {
        return [lrange $row 2 3]
      }
    }
  }
  error "no budget for the $direction port $name"
}

proc set_port_budgets {table clock clock_port} {
  # One tool returns the design's name, the other an object that has one.
  set design [current_design]
  if {![regexp {^[A-Za-z_][A-Za-z0-9_$]*$} $design]} {
    set design [get_name $design]
  }
  set tiers [read_port_budgets $table $design]

  set groups [dict create]
  foreach direction {in out} ports [list [all_inputs] [all_outputs]] {
    foreach port $ports {
      set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
      if {$name ne $clock_port} {
        dict lappend groups [list $direction {*}[port_budget $tiers $name $direction]] $port
      }
    }
  }

  dict for {key ports} $groups {
    lassign $key direction max min
    if {$direction eq "in"} {
      set_input_delay -max $max -clock $clock $ports
      set_input_delay -min $min -clock $clock $ports
    } else {
      set_output_delay -max $max -clock $clock $ports
      set_output_delay -min $min -clock $clock $ports
    }
  }
}
