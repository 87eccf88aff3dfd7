# SLACK BY CORNER
# The flow's own metrics give the worst slack over all corners, so setup,
# hold, recovery and removal are written here per corner for the sign-off
# check. Recovery and removal are also part of the setup and hold figures, and
# are written apart so that a reset path that is no longer timed shows as a
# missing figure.
set sta_recovery_removal_checks_enabled 1

proc worst_path_slack {corner delay args} {
  set paths [find_timing_paths {*}$args -corner $corner -path_delay $delay \
    -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return missing
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

set report_file [file join $::env(REPORTS_DIR) corner_slack.rpt]
set report [open $report_file w]
foreach corner $::env(CORNERS) {
  set setup [format %.1f [worst_slack -corner $corner -max]]
  set hold [format %.1f [worst_slack -corner $corner -min]]
  set recovery [worst_path_slack $corner max -path_group asynchronous]
  set removal [worst_path_slack $corner min -path_group asynchronous]
  puts $report "$corner setup $setup hold $hold recovery $recovery removal $removal"
}
close $report

# PORT PATHS
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set report [open [file join $::env(REPORTS_DIR) port_slack.rpt] w]
foreach corner $::env(CORNERS) {
  set figures {}
  foreach {name delay side ports} [list input_setup max -from $inputs input_hold min -from $inputs \
      output_setup max -to $outputs output_hold min -to $outputs] {
    lappend figures $name [worst_path_slack $corner $delay $side $ports]
  }
  puts $report "$corner $figures"
}
close $report
