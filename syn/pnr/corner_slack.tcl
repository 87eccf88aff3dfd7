# SLACK BY CORNER
# The flow's own metrics give the worst slack over all corners, so setup and
# hold are written here per corner for the sign-off check.
set report_file [file join $::env(REPORTS_DIR) corner_slack.rpt]
set report [open $report_file w]
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts $report [format "%s setup %.1f hold %.1f" $corner $setup $hold]
}
close $report
