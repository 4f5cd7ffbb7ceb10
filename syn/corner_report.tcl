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

# ROUTING
# Nets of fewer than two pins need no wire. design_is_routed also finds a net whose wires leave a
# pin open, which a count of bare nets misses.
if {$stage == 6} {
  set routable_nets 0
  set unrouted_nets [list]
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[$net getITermCount] + [$net getBTermCount] < 2} {
      continue
    }
    incr routable_nets
    if {[$net getWire] eq "NULL"} {
      lappend unrouted_nets [$net getName]
    }
  }
  set channel [open $::env(REPORTS_DIR)/6_routing.rpt w]
  puts $channel "design routed [design_is_routed]"
  puts $channel "nets to route $routable_nets"
  puts $channel "unrouted nets [llength $unrouted_nets]"
  foreach name [lrange $unrouted_nets 0 19] {
    puts $channel "unrouted net $name"
  }
  close $channel
}
