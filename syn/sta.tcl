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

# Worst path between units
# The netlist is flat here, so a unit is the first two levels of a cell's name with generate indices folded, and a
# port is a unit of its own. Each endpoint gives its worst path only, so a pair shows the paths that are worst at
# their endpoint.
proc unit_of {name} {
  set parts [split $name "/"]
  set levels [expr {[llength $parts] - 2}]
  if {[llength $parts] < 2} {
    return port
  } elseif {$levels < 1} {
    return top
  }
  regsub -all {\[[0-9]+\]} [join [lrange $parts 0 [expr {min(1, $levels - 1)}]] "/"] {[]} unit
  return $unit
}

set pair_slack [dict create]
set pair_path [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count 400000 -endpoint_path_count 1 -slack_max 1000] {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set pair "[unit_of $start] -> [unit_of $end]"
  if {[unit_of $start] eq [unit_of $end]} {
    continue
  }
  set slack [get_property $path slack]
  if {![dict exists $pair_slack $pair] || $slack < [dict get $pair_slack $pair]} {
    dict set pair_slack $pair $slack
    dict set pair_path $pair "$start -> $end"
  }
}
foreach pair [lsort [dict keys $pair_slack]] {
  puts [format "between %s slack %.1f (%s)" $pair [dict get $pair_slack $pair] [dict get $pair_path $pair]]
}

# Each Hough column of the track finder registers its own read buffer select
set selects [get_cells -quiet -hierarchical {*u_column/read_buffer*}]
puts "read buffer select flops [llength $selects]"
if {[llength $selects] > 0} {
  report_checks -path_delay max -from $selects -format end -group_path_count 5
}
