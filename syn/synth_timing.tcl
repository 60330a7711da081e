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
set flop_count 0
set macro_count 0
foreach cell [get_cells -hierarchical *] {
  set ref_name [get_property $cell ref_name]
  if { [string match {D[HL]Lx*} $ref_name] } {
    incr latch_count
  } elseif { [string match {DFF*} $ref_name] || [string match {SDF*} $ref_name] } {
    incr flop_count
  } elseif { [string match {fake*} $ref_name] } {
    incr macro_count
  }
}
puts $report "design $::env(DESIGN_NAME) cells $cell_count flops $flop_count\
 macros $macro_count latches $latch_count"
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

# Count the cells a path passes through, leaving out a launching register
proc path_levels { path } {
  set levels 0
  set points [get_property $path points]
  set from_register [expr { ![get_property [get_property [lindex $points 0] pin] is_port] }]
  foreach point $points {
    set pin [get_property $point pin]
    if { ![get_property $pin is_port] && [get_property $pin direction] == "output" } {
      incr levels
    }
  }
  return [expr { $levels - $from_register }]
}

# List the worst combinational path from an input port into each output port
set input_names {}
foreach port [all_inputs -no_clocks] {
  if { [lsearch -exact $reset_ports $port] < 0 } {
    dict set input_names [get_full_name $port] 1
  }
}
set io_lines {}
foreach output [all_outputs] {
  set sources {}
  foreach start [get_fanin -to $output -startpoints_only -flat] {
    if { [dict exists $input_names [get_full_name $start]] } {
      lappend sources $start
    }
  }
  if { [llength $sources] > 0 } {
    set paths [find_timing_paths -from $sources -to $output -corner WC -path_delay max]
    if { [llength $paths] == 0 } {
      lappend io_lines [format "io path %s -> %s unconstrained" \
        [get_full_name [lindex $sources 0]] [get_full_name $output]]
    } else {
      set path [lindex $paths 0]
      lappend io_lines [format "io path %s -> %s slack %.1f ps levels %d" \
        [get_full_name [get_property $path startpoint]] [get_full_name $output] \
        [get_property $path slack] [path_levels $path]]
    }
  }
}
set report [open $report_file a]
puts $report "input to output paths [llength $io_lines]"
foreach line $io_lines {
  puts $report $line
}

# Time the named ports that cross into a neighbouring unit, from an input or to an output
set crossing_ports {}
if { [info exists ::env(SYNTH_CROSSING_PORTS)] } {
  set crossing_ports $::env(SYNTH_CROSSING_PORTS)
}
foreach name $crossing_ports {
  set port [get_ports -quiet $name]
  if { [llength $port] == 0 } {
    puts $report "crossing port $name missing"
    continue
  }
  if { [get_property [lindex $port 0] direction] == "input" } {
    set paths [find_timing_paths -from $port -corner WC -path_delay max]
  } else {
    set paths [find_timing_paths -to $port -corner WC -path_delay max]
  }
  if { [llength $paths] == 0 } {
    puts $report "crossing port $name unconstrained"
  } else {
    set path [lindex $paths 0]
    puts $report [format "crossing path %s -> %s slack %.1f ps levels %d" \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]] \
      [get_property $path slack] [path_levels $path]]
  }
}
close $report

puts [format "setup WC worst slack %.1f ps, hold BC worst slack %.1f ps, %d cells, %d latches" \
  $setup_wns $hold_wns $cell_count $latch_count]
puts "Report in $report_file"
if { $setup_wns < 0 } {
  puts "FAIL: negative setup slack at WC after synthesis"
  exit 1
}
puts "PASS: no negative setup slack at WC after synthesis"
