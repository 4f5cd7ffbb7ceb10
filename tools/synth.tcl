set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
file mkdir $out

# LIBRARIES
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}

# DESIGN
set list [open $::env(SYNTH_FILE_LIST)]
set files [list]
foreach line [split [read $list] "\n"] {
  regsub {//.*} $line {} line
  if {[string trim $line] ne ""} {
    lappend files [string trim $line]
  }
}
close $list
set parameters [list]
foreach parameter $::env(SYNTH_PARAMS) {
  lappend parameters -parameter $parameter
}

# UNIT BORDERS
# With SYNTH_KEEP the named units keep their borders, so that the area report lists each one.
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP)
}
read_rtl -top $top {*}$parameters {*}$files
read_sdc $::env(SYNTH_SDC)

# TIGHTER CLOCK
# Synthesis builds each path just fast enough for its target, and detailed placement has cost
# such paths up to 164 ps of wire. The clock is built with SYNTH_SETUP_UNCERTAINTY in place of the
# constraints' 50 ps, so that the mapper leaves that room.
set_clock_uncertainty -setup $::env(SYNTH_SETUP_UNCERTAINTY) [all_clocks]

# BUILD
set_thread_count $::env(SYNTH_THREADS)
synthesize -stages $out/stages
write_netlist $out/$top.v

# REPORTS
report_cell_usage > $out/area.rpt
report_design_area >> $out/area.rpt
report_memories > $out/memories.rpt
report_checks -path_delay max -path_count 20 > $out/timing_setup.rpt
report_checks -path_delay min -path_count 5 > $out/timing_hold.rpt
report_wns > $out/slack.rpt
report_tns >> $out/slack.rpt
report_estimate > $out/estimate.rpt
