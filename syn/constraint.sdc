# 440 MHz, ASAP7 units are picoseconds
current_design dpf_top

set clk_period 2273
create_clock -name clk -period $clk_period [get_ports clk]

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * 0.30}] -clock clk $inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock clk $inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock clk [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock clk [all_outputs]
