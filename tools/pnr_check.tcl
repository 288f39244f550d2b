# Checks on the finished layout, run on laypnr by the stock flow's run target

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set report $::env(REPORTS_DIR)/6_signoff.rpt
set faults {}

# Setup and hold at every corner
set channel [open $report w]
if {[llength $::env(CORNERS)] == 0} {
  lappend faults "no corners"
}
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $channel [format "corner %s setup %.3f hold %.3f" $corner $setup $hold]
  if {$setup > 1e29 || $hold > 1e29} {
    lappend faults "nothing timed at $corner"
  }
  if {$setup < 0} {
    lappend faults "setup slack $setup ns at $corner"
  }
  if {$hold < 0} {
    lappend faults "hold slack $hold ns at $corner"
  }
}

# Opens and dead ends in the routed metal
set wiring [check_wiring]
puts $channel "wiring_faults $wiring"
if {$wiring != 0} {
  lappend faults "$wiring wiring faults"
}

# Power grid in one piece, macros included
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net} connected] || $connected != 1} {
    lappend faults "power grid of $net not connected"
  }
  puts $channel "power_grid $net $connected"
}

# Router DRC count, from the route step's metrics
set channel_json [open $::env(LOG_DIR)/5_2_route.json r]
set metrics [read $channel_json]
close $channel_json
if {![regexp {"detailedroute__route__drc_errors":\s*(\d+)} $metrics -> drc]} {
  set drc none
  lappend faults "no DRC count in the route metrics"
} elseif {$drc != 0} {
  lappend faults "$drc router DRC violations"
}
puts $channel "router_drc $drc"
close $channel

# Worst paths, for the record
report_checks -path_delay max -corner slow -group_path_count 10 -format end >> $report
report_checks -path_delay min -corner fast -group_path_count 10 -format end >> $report
report_checks -path_delay max -corner slow -group_path_count 10 > $::env(REPORTS_DIR)/6_signoff_setup_paths.rpt
report_checks -path_delay min -corner fast -group_path_count 10 > $::env(REPORTS_DIR)/6_signoff_hold_paths.rpt

if {[llength $faults] > 0} {
  puts "pnr check failed: [join $faults {, }]"
  exit 1
}
puts "pnr check passed"
