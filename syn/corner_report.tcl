# CORNER SLACKS
# The same hook runs after the clock tree and after the final report. The report is named after
# the stage, which is told by the final database, because the flow writes it before this hook.
set stage [expr {[file exists $::env(RESULTS_DIR)/6_final.odb] ? 6 : 4}]
set report $::env(REPORTS_DIR)/${stage}_corners.rpt
set clock_report $::env(REPORTS_DIR)/${stage}_clock.rpt
set_propagated_clock [all_clocks]
foreach name [list $report $clock_report] {
  close [open $name w]
}
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set channel [open $report a]
    puts $channel "corner $corner path_delay $delay"
    close $channel
    report_checks -path_delay $delay -scenes $corner -format slack_only >> $report
  }

  # TREE
  set channel [open $clock_report a]
  puts $channel "corner $corner"
  close $channel
  report_clock_latency -clock clk -scenes $corner >> $clock_report
  report_clock_skew -clock clk -scenes $corner >> $clock_report
}
