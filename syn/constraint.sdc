# 440 MHz, ASAP7 units are picoseconds
set clk_period 2273

current_design $::env(DESIGN_NAME)
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clk_period [get_ports clk]
} else {
  # A combinational unit is timed on a virtual clock, between the flops of the unit around it
  create_clock -name clk -period $clk_period
}

# Port budgets in fractions of the period
set in_max [expr {$clk_period * 0.30}]
set in_min [expr {$clk_period * 0.05}]
set out_max [expr {$clk_period * 0.30}]
set out_min [expr {-$clk_period * 0.03}]

# Every input is driven by a flop on clk outside the block, through at most a buffer chain and some
# wire, so 30% of the period is left to the driver and 5% is the fastest it can change (its
# clock-to-q alone). Every output is captured by a flop on clk. The capturing side may add 30% of
# logic and wire before its setup, and may see its clock up to 3% late, which is the negative
# minimum (an output must not change sooner than that after the edge).
proc port_group {patterns} {
  set ports {}
  foreach pattern $patterns {
    set ports [concat $ports [get_ports -quiet $pattern]]
  }
  return $ports
}

# Links and markers
# From the output register of the link deserializers and the timing distribution
set link_inputs [port_group {link_valid* link_eoe* link_data* bx_marker orbit_marker}]

# Register bus
# From the APB interconnect, which registers its select and address before the slave
set apb_inputs [port_group {psel penable pwrite paddr* pwdata* pstrb* pprot*}]

# Resets
# Both resets are synchronous and come from a reset synchronizer flop on clk, so they are timed as
# ordinary data inputs. The flow builds their buffer tree during placement.
set reset_inputs [port_group {rst rst_core rst_apb}]

# Unit inputs
# A unit laid out on its own takes every other input from the register stage of the unit before it
set unit_inputs [delete_from_list [all_inputs] \
  [concat [get_ports -quiet clk] $link_inputs $apb_inputs $reset_inputs]]

# Launch clock of the unit inputs
# In the block the unit inputs come from flops on the same clock tree as the unit's own flops. A unit laid out alone
# therefore launches them from a virtual clock with the insertion delay of its clock tree, because from the ideal
# edge its bare port-to-flop paths miss hold by that delay. We use one figure for every unit, 175 ps, the smallest
# BC insertion delay of the output formatter's tree. It must be source latency, because the flow drops network
# latency once the clock is propagated. The block's top-level ports stay on clk. A unit whose own tree is shallower
# would be judged too kindly for hold by this figure, so syn/pnr_check.tcl times every finished layout again with
# the inputs launched from the unit's own tree, and a unit must pass under both.
set unit_latency 175
set unit_clock clk
if {[llength $unit_inputs] > 0 && [llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk_unit -period $clk_period
  set_clock_latency -source $unit_latency [get_clocks clk_unit]
  set unit_clock clk_unit
}

foreach {group clock} [list link_inputs clk apb_inputs clk reset_inputs clk unit_inputs $unit_clock] {
  set ports [set $group]
  if {[llength $ports] > 0} {
    set_input_delay -max $in_max -clock $clock $ports
    set_input_delay -min $in_min -clock $clock $ports
    set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $ports
  }
}

# Output stream
# Captured by the input register of the output serializer
set stream_outputs [port_group {out_valid out_first out_last out_data*}]

# Register bus and interrupt
# prdata, pready and pslverr return to the APB interconnect, whose read mux sits before its capture
# flop, and irq goes to the interrupt controller, which registers it
set apb_outputs [port_group {prdata* pready pslverr irq}]

# Unit outputs
# A unit laid out on its own drives every other output into the unit after it
set unit_outputs [delete_from_list [all_outputs] [concat $stream_outputs $apb_outputs]]

foreach group {stream_outputs apb_outputs unit_outputs} {
  set ports [set $group]
  if {[llength $ports] > 0} {
    set_output_delay -max $out_max -clock clk $ports
    set_output_delay -min $out_min -clock clk $ports
    # About four gate inputs, in fF
    set_load 2.0 $ports
  }
}
