proc track_pattern {block layer direction} {
  set grid [$block findTrackGrid $layer]
  if {$grid eq "NULL"} {
    error "no tracks on [$layer getName]"
  }
  if {$direction eq "HORIZONTAL"} {
    set lines [$grid getGridY]
  } else {
    set lines [$grid getGridX]
  }
  if {[llength $lines] < 2} {
    error "too few tracks on [$layer getName]"
  }
  return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

# Distance from a coordinate to the nearest line of a pattern
proc track_offset {coordinate pattern} {
  lassign $pattern origin pitch
  set steps [expr {round(double($coordinate - $origin) / $pitch)}]
  return [expr {$origin + $steps * $pitch - $coordinate}]
}

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set moved 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # FIRST SIGNAL PIN
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] ne "NULL"} {
          set pin_box $box
          set pin_iterm $iterm
          break
        }
      }
      if {$pin_box ne ""} {
        break
      }
    }
    if {$pin_box ne ""} {
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }

  # Pin centre in the placed frame
  set pin_layer [$pin_box getTechLayer]
  set rect [$pin_iterm getBBox]
  set center_x [expr {([$rect xMin] + [$rect xMax]) / 2}]
  set center_y [expr {([$rect yMin] + [$rect yMax]) / 2}]

  # The pin layer's own tracks fix one axis and the layer above fixes the other.
  set across [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  if {[$pin_layer getDirection] eq "HORIZONTAL"} {
    set dy [track_offset $center_y [track_pattern $block $pin_layer HORIZONTAL]]
    set dx [track_offset $center_x [track_pattern $block $across VERTICAL]]
  } else {
    set dx [track_offset $center_x [track_pattern $block $pin_layer VERTICAL]]
    set dy [track_offset $center_y [track_pattern $block $across HORIZONTAL]]
  }

  # The M4 pins lie on a 0.144 um pitch from a 0.060 um offset, which meets the 0.048 um
  # tracks only when the macro's origin is on that pitch too. Off the tracks the router
  # reaches each pin with a jog, and every jog breaks the spacing to the next pin.
  if {$dx != 0 || $dy != 0} {
    set x [[$inst getBBox] xMin]
    set y [[$inst getBBox] yMin]
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
    $inst setPlacementStatus $status
    incr moved
  }
}

puts "snap_macros: $moved macros moved onto the pin tracks"
