# Per-corner timing and routing completeness of a finished layout, read by syn/pnr_report.py
source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(CHECK_STAGE)] ? $::env(CHECK_STAGE) : "6_final"}]
load_design $stage.odb $stage.sdc
set_propagated_clock [all_clocks]
if {[file exists $::env(RESULTS_DIR)/$stage.spef]} {
  read_spef $::env(RESULTS_DIR)/$stage.spef
  puts "parasitics spef"
} else {
  estimate_parasitics -placement
  puts "parasitics placement"
}

# Worst slack per corner
foreach corner $::env(CORNERS) {
  puts [format "slack %s setup %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts [format "slack %s hold %.1f" $corner [sta::worst_slack -min -corner $corner]]
}

# Clock tree insertion delay per corner, to compare with the launch latency of the unit inputs
if {[llength [get_ports -quiet clk]] > 0} {
  foreach corner $::env(CORNERS) {
    sta::redirect_string_begin
    report_clock_latency -clocks clk -scenes $corner -digits 1
    set text [sta::redirect_string_end]
    if {![regexp {\n\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency\n} $text -> low high]} {
      error "no clock tree latency for corner $corner"
    }
    puts [format "latency %s %.1f %.1f" $corner $low $high]
    set tree($corner) [list $low $high]
  }
} else {
  puts "latency none"
}

# The SDC launches a unit's internal inputs at one source latency for every unit. Where the unit's own tree is
# shallower or deeper, that figure is optimistic for hold or for setup, so the slacks are also taken with the
# inputs launched from the unit's own tree in each corner: at its smallest insertion delay for hold and its largest
# for setup. A unit passes only under both launch models.
if {[llength [get_clocks -quiet clk_unit]] > 0} {
  foreach corner $::env(CORNERS) {
    lassign $tree($corner) low high
    set_clock_latency -source -min $low [get_clocks clk_unit]
    set_clock_latency -source -max $high [get_clocks clk_unit]
    puts [format "own tree %s setup %.1f hold %.1f" $corner [sta::worst_slack -max -corner $corner] \
      [sta::worst_slack -min -corner $corner]]
  }
} else {
  puts "own tree none"
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "unrouted [$net getName]"
    }
  }
}
puts "unrouted nets $unrouted"
