# Run by the flow after its final report, with the routed design and its parasitics loaded.
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report "routed [design_is_routed]"

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}
close $report

# WORST PATHS PER CORNER
set paths $::env(REPORTS_DIR)/6_corner_paths.rpt
file delete $paths
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -corner $corner -path_delay $delay -fields {fanout} -digits 1 >> $paths
  }
}
