# Timing of a layout by wire estimates

# This stands in for the sign-off figures where the final extraction refuses a layout with
# router shorts. It reads the last routed or globally routed database and times it at both
# corners with wire estimates, so its slack is only a guide.
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $::env(LAYOUT_DB)
read_sdc $::env(LAYOUT_SDC)
set_propagated_clock [all_clocks]
source $::env(PLATFORM_DIR)/setRC.tcl
if {[catch {estimate_parasitics -global_routing}]} {
  puts "route timing: no global routes kept, timing by placement"
  estimate_parasitics -placement
}

# Write the worst slack of each corner, then the worst ends and paths
set report [open $::env(LAYOUT_REPORT) w]
foreach corner {WC BC} {
  puts $report [format "%s setup %.1f hold %.1f" $corner [worst_slack -max -corner $corner] \
    [worst_slack -min -corner $corner]]
}
close $report
foreach corner {WC BC} {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 20 -format end >> $::env(LAYOUT_REPORT)
    report_checks -path_delay $delay -corner $corner -fields {fanout cap slew} >> $::env(LAYOUT_REPORT)
  }
}
puts "route timing: wrote $::env(LAYOUT_REPORT)"
