# CORNER SLACKS
set report $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $report w]
close $channel
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set channel [open $report a]
    puts $channel "corner $corner path_delay $delay"
    close $channel
    report_checks -path_delay $delay -scenes $corner -format slack_only >> $report
  }
}
