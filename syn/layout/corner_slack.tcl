# worst setup and hold slack of each corner, for the sign-off check
set slack_report $::env(REPORTS_DIR)/6_corner_slack.rpt
set handle [open $slack_report w]
puts $handle "recovery and removal checks $::sta_recovery_removal_checks_enabled"
close $handle
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set handle [open $slack_report a]
    puts $handle "corner $corner $delay"
    close $handle
    report_checks -path_delay $delay -corner $corner -format slack_only -digits 3 >> $slack_report
  }
}
