# Post-synthesis timing at both corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Leave the reset port out because its tree is only buffered at placement
set reset_ports [get_ports -quiet rst_n]
if { [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}

set report_file [file join $::env(REPORTS_DIR) synth_timing.rpt]
set report [open $report_file w]

# Summarize worst and total negative slack
set setup_wns [worst_slack -corner WC -max]
set setup_tns [total_negative_slack -corner WC -max]
set hold_wns [worst_slack -corner BC -min]
set hold_tns [total_negative_slack -corner BC -min]
set cell_count [llength [get_cells -hierarchical *]]
set latch_count 0
foreach cell [get_cells -hierarchical *] {
  if { [string match {D[HL]Lx*} [get_property $cell ref_name]] } {
    incr latch_count
  }
}
puts $report "design $::env(DESIGN_NAME) cells $cell_count latches $latch_count"
puts $report [format "setup WC worst %.1f ps total %.1f ps" $setup_wns $setup_tns]
puts $report [format "hold  BC worst %.1f ps total %.1f ps (before clock tree and hold repair)" \
  $hold_wns $hold_tns]
close $report

# Append the worst paths and the failing endpoints
report_checks -corner WC -path_delay max -group_path_count 1 -fields {fanout cap slew} \
  -digits 1 >> $report_file
report_checks -corner WC -path_delay max -group_path_count 30 -endpoint_path_count 1 \
  -format end -digits 1 >> $report_file
report_checks -corner BC -path_delay min -group_path_count 1 -digits 1 >> $report_file

puts [format "setup WC worst slack %.1f ps, hold BC worst slack %.1f ps, %d cells, %d latches" \
  $setup_wns $hold_wns $cell_count $latch_count]
puts "Report in $report_file"
if { $setup_wns < 0 } {
  puts "FAIL: negative setup slack at WC after synthesis"
  exit 1
}
puts "PASS: no negative setup slack at WC after synthesis"
