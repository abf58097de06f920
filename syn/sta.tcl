# Slow-corner timing of the synthesized netlist
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# The reset nets have no buffer tree before placement, so their fanout delay is not meaningful yet
set_false_path -from [get_ports {rst_core rst_apb}]

report_checks -path_delay max -group_path_count 10 -format end -fields {slew cap}
report_checks -path_delay max -group_path_count 3 -format full_clock_expanded
report_checks -path_delay min -group_path_count 3
report_wns
report_tns
report_design_area
set flops [llength [all_registers -edge_triggered]]
puts "flops $flops"
puts "cells [llength [get_cells -hierarchical *]]"
