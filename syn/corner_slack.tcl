# Worst setup and hold slack at each corner, for the layout summary
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report "$corner $setup $hold"
}
close $report
