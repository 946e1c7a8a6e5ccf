# Macro pins on the routing grid

set block [ord::get_db_block]
set tech [$block getTech]
set m4_rows [[$block findTrackGrid [$tech findLayer M4]] getGridY]
set m5_columns [[$block findTrackGrid [$tech findLayer M5]] getGridX]
set keepout [expr {round($::env(MACRO_PIN_KEEPOUT) * [$block getDefUnits])}]
set blockage_gap [expr {round(0.1 * [$block getDefUnits])}]

# Find the track nearest to a coordinate
proc nearest_track {tracks value} {
  set low 0
  set high [expr {[llength $tracks] - 1}]
  while {$high - $low > 1} {
    set middle [expr {($low + $high) / 2}]
    if {[lindex $tracks $middle] <= $value} {
      set low $middle
    } else {
      set high $middle
    }
  }
  set below [lindex $tracks $low]
  set above [lindex $tracks $high]
  if {abs($value - $below) <= abs($above - $value)} {
    return $below
  }
  return $above
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Find the pin column from the first signal pin
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin_box [$iterm getBBox]
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }
  set inst_box [$inst getBBox]
  if {[$pin_box xMin] == [$inst_box xMin]} {
    set side left
    set outer_edge [$pin_box xMin]
  } else {
    set side right
    set outer_edge [$pin_box xMax]
  }

  # Centre every pin on an M4 track and put the outer pin edge on an M5 track, so that every
  # macro meets the routing grid in the same way whatever its placed origin
  set pin_centre [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  set shift_y [expr {[nearest_track $m4_rows $pin_centre] - $pin_centre}]
  set shift_x [expr {[nearest_track $m5_columns $outer_edge] - $outer_edge}]
  set location [$inst getLocation]
  set x [expr {[lindex $location 0] + $shift_x}]
  set y [expr {[lindex $location 1] + $shift_y}]
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation $x $y
  $inst setPlacementStatus $status
  puts "macro grid: [$inst getName] [$inst getOrient] pins $side, moved by $shift_x $shift_y"

  # Block M5 over the pin column. A via landed inside a 24 nm pin makes the router patch the
  # pin's minimum area toward the macro's power straps, 24 nm behind it. With M5 blocked, every
  # pin is reached by an M4 wire from outside and its via is dropped clear of the macro.
  if {$keepout > 0} {
    set edge [expr {$outer_edge + $shift_x}]
    set inst_box [$inst getBBox]
    if {$side eq "left"} {
      set x_low [expr {$edge - $keepout}]
      set x_high [expr {$edge + $blockage_gap}]
    } else {
      set x_low [expr {$edge - $blockage_gap}]
      set x_high [expr {$edge + $keepout}]
    }
    odb::dbObstruction_create $block [$tech findLayer M5] $x_low [$inst_box yMin] $x_high \
      [$inst_box yMax]
  }
}

# Report the room in front of every pin column. The wires of a whole column leave the macro on
# M4 on that side, so a column that faces another macro or the core edge at close range cannot
# be routed.
set core [$block getCoreArea]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
foreach inst $macros {
  set box [$inst getBBox]
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin_box [$iterm getBBox]
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }
  if {[$pin_box xMin] == [$box xMin]} {
    set side left
    set room [expr {[$box xMin] - [$core xMin]}]
  } else {
    set side right
    set room [expr {[$core xMax] - [$box xMax]}]
  }
  foreach other $macros {
    if {$other eq $inst} {
      continue
    }
    set other_box [$other getBBox]
    if {[$other_box yMax] <= [$box yMin] || [$other_box yMin] >= [$box yMax]} {
      continue
    }
    if {$side eq "left" && [$other_box xMax] <= [$box xMin]} {
      set room [expr {min($room, [$box xMin] - [$other_box xMax])}]
    } elseif {$side eq "right" && [$other_box xMin] >= [$box xMax]} {
      set room [expr {min($room, [$other_box xMin] - [$box xMax])}]
    }
  }
  puts [format "macro room: %s at %.2f %.2f, %.2f by %.2f um, pins %s, %.2f um clear" \
    [$inst getName] [expr {double([$box xMin]) / [$block getDefUnits]}] \
    [expr {double([$box yMin]) / [$block getDefUnits]}] \
    [expr {double([$box getDX]) / [$block getDefUnits]}] \
    [expr {double([$box getDY]) / [$block getDefUnits]}] $side \
    [expr {double($room) / [$block getDefUnits]}]]
}
