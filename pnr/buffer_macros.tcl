# Buffer macro floorplan

# Place the 16 buffer macros in two columns of back-to-back pairs, four pairs high, with every
# pin column facing open rows. The macro placer put some pin columns 2 um from the back of
# another macro, where the 523 wires of a column crowd the passage.
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core getDX]) / $dbu}]
set core_height [expr {double([$core getDY]) / $dbu}]

# Find the macro of each bank and lane
set macros [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {![regexp {g_bank\\?\[(\d+)\\?\]\.u_bank\.g_lane\\?\[(\d+)\\?\]} [$inst getName] -> bank lane]} {
    error "buffer macros: no bank and lane in [$inst getName]"
  }
  dict set macros $bank $lane $inst
}
set banks [dict size $macros]
set lanes [dict size [dict get $macros 0]]
if {$banks != 4 || $lanes != 4} {
  error "buffer macros: expected 4 banks of 4 lanes, found $banks banks of $lanes lanes"
}
set master [[dict get $macros 0 0] getMaster]
set macro_width [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]

# Share the room left and right of the two columns 1:2:1, and above and below the rows evenly
set back_gap 1.0
set pair_width [expr {2 * $macro_width + $back_gap}]
set side_room [expr {($core_width - 2 * $pair_width) / 4}]
set row_gap [expr {($core_height - 4 * $macro_height) / 5}]
if {$side_room < 20 || $row_gap < 2} {
  error "buffer macros: core of $core_width by $core_height um leaves too little room"
}

# Put banks 0 and 1 in the left column and 2 and 3 in the right, two lanes to a row, the even
# lane with its pins on the left and the odd lane with its pins on the right
for {set bank 0} {$bank < 4} {incr bank} {
  set column [expr {$bank / 2}]
  set pair_x [expr {$core_x + $side_room + $column * ($pair_width + 2 * $side_room)}]
  for {set lane 0} {$lane < 4} {incr lane} {
    set row [expr {($bank % 2) * 2 + $lane / 2}]
    set y [expr {$core_y + $core_height - ($row + 1) * ($macro_height + $row_gap)}]
    if {$lane % 2 == 0} {
      set x $pair_x
      set orientation R0
    } else {
      set x [expr {$pair_x + $macro_width + $back_gap}]
      set orientation MY
    }
    set inst [dict get $macros $bank $lane]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
    puts [format "buffer macros: bank %d lane %d at %.2f %.2f %s" $bank $lane $x $y $orientation]
  }
}
