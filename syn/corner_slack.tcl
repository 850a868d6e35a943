# The flow's metrics keep only the worst slack over all corners, so the worst
# setup and hold slack of each corner are written to their own report.
set report [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  puts $report [format "%s setup %.2f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "%s hold %.2f" $corner [worst_slack -min -corner $corner]]
}
close $report
