# Layout sign-off checks

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report_file [file join $::env(REPORTS_DIR) pnr_check.rpt]
set report [open $report_file w]
set failures 0

proc check { report name passed detail } {
  upvar failures failures
  set verdict [expr { $passed ? "PASS" : "FAIL" }]
  if { !$passed } {
    incr failures
  }
  puts $report "$verdict: $name ($detail)"
  puts "$verdict: $name ($detail)"
}

# Count nets left without wires
check $report "every net routed" [design_is_routed] "design_is_routed"

# Read the router's last violation count from its metrics
set route_metrics [file join $::env(LOG_DIR) 5_2_route.json]
set drc_errors -1
if { [file exists $route_metrics] } {
  package require json
  set channel [open $route_metrics r]
  set metrics [json::json2dict [read $channel]]
  close $channel
  if { [dict exists $metrics detailedroute__route__drc_errors] } {
    set drc_errors [dict get $metrics detailedroute__route__drc_errors]
  }
}
check $report "no router DRC violation" [expr { $drc_errors == 0 }] \
  "detailedroute__route__drc_errors $drc_errors"

# Time the extracted parasitics at both corners; without them the timing checks fail
set spef [file join $::env(RESULTS_DIR) 6_final.spef]
set have_spef [file exists $spef]
check $report "extracted parasitics" $have_spef $spef
if { $have_spef } {
  read_spef $spef
} else {
  estimate_parasitics -global_routing
}
set_propagated_clock [all_clocks]
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  check $report "setup at $corner" [expr { $setup >= 0 }] [format "worst slack %.1f ps" $setup]
  check $report "hold at $corner" [expr { $hold >= 0 }] [format "worst slack %.1f ps" $hold]
  report_checks -corner $corner -path_delay max -group_path_count 1 -digits 1 >> $report_file
  report_checks -corner $corner -path_delay min -group_path_count 1 -digits 1 >> $report_file
}
close $report

if { $failures > 0 } {
  puts "FAIL: $failures layout checks failed, see $report_file"
  exit 1
}
puts "PASS: layout of $::env(DESIGN_NAME) routed, clean and timed at $::env(CORNERS)"
