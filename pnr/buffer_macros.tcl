# Buffer macro floorplan

# Place the buffer macros in two columns of back-to-back pairs, with every pin column facing
# open rows. The macro placer put some pin columns 2 um from the back of another macro, where
# the 523 wires of a column crowd the passage.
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
set master [[dict get $macros 0 0] getMaster]
set macro_width [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]

# Share the room left and right of two columns 1:2:1, and above and below the rows evenly. A
# small die takes one column with the room split evenly on both sides.
set pairs [expr {($banks * $lanes + 1) / 2}]
set back_gap 1.0
set pair_width [expr {2 * $macro_width + $back_gap}]
foreach columns {2 1} {
  set rows [expr {($pairs + $columns - 1) / $columns}]
  set side_room [expr {($core_width - $columns * $pair_width) / (2 * $columns)}]
  set row_gap [expr {($core_height - $rows * $macro_height) / ($rows + 1)}]
  if {$side_room >= 20 && $row_gap >= 2} {
    break
  }
}
if {$side_room < 20 || $row_gap < 2} {
  error "buffer macros: core of $core_width by $core_height um leaves too little room"
}
puts "buffer macros: $banks banks of $lanes lanes in $columns columns of $rows pairs"

# Fill the columns of pairs from the top, left column first, lower banks first. The first
# macro of a pair has its pins on the left and the second on the right.
for {set bank 0} {$bank < $banks} {incr bank} {
  for {set lane 0} {$lane < $lanes} {incr lane} {
    set index [expr {$bank * $lanes + $lane}]
    set pair [expr {$index / 2}]
    set column [expr {$pair / $rows}]
    set row [expr {$pair % $rows}]
    set pair_x [expr {$core_x + $side_room + $column * ($pair_width + 2 * $side_room)}]
    set y [expr {$core_y + $core_height - ($row + 1) * ($macro_height + $row_gap)}]
    if {$index % 2 == 0} {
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
