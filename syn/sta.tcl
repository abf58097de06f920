# Slow-corner timing of the synthesized netlist
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# The reset nets have no buffer tree before placement, so their fanout delay is not meaningful yet
set resets [get_ports -quiet {rst rst_core rst_apb}]
if {[llength $resets] > 0} {
  set_false_path -from $resets
}

report_checks -path_delay max -group_path_count 20 -format end -fields {slew cap}
report_checks -path_delay max -group_path_count 3 -format full_clock_expanded
report_checks -path_delay min -group_path_count 3
report_wns
report_tns
report_design_area

# Failing endpoints by unit instance, generate indices folded
set failing [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
set units [dict create]
foreach path $failing {
  set name [get_full_name [get_property $path endpoint]]
  regsub -all {\[[0-9]+\]} [join [lrange [split $name "/"] 0 1] "/"] {[]} unit
  dict incr units $unit
}
foreach unit [lsort [dict keys $units]] {
  puts "failing $unit [dict get $units $unit]"
}
puts "failing endpoints [llength $failing]"
puts "flops [llength [all_registers -edge_triggered]]"
puts "cells [llength [get_cells -hierarchical -filter is_hierarchical==0 *]]"
