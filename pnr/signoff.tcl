# Sign-off figures of a finished layout

set report_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set report [open $report_file w]
set block [ord::get_db_block]
set dbu [$block getDefUnits]
puts "signoff: writing $report_file"

# Count cells, macros and area, leaving out taps, fillers and decaps
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "==== cells"
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]

# Report the worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  puts $report "==== timing $corner"
  puts $report [format "setup %.1f" [worst_slack -max -corner $corner]]
  puts $report [format "hold %.1f" [worst_slack -min -corner $corner]]
}

# Keep the worst ends and the worst path of each kind at each corner
set paths_file [file join $::env(REPORTS_DIR) 6_signoff_paths.rpt]
close [open $paths_file w]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 20 -format end >> $paths_file
    report_checks -path_delay $delay -corner $corner -fields {fanout cap slew} >> $paths_file
  }
}

# Count the nets that join two pins or more and have no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "==== routing"
puts $report "unrouted $unrouted"
puts $report "==== end"
close $report
