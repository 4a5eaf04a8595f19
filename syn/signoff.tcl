set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

proc rect_area { rect dbu } {
  expr { double([$rect dx]) * [$rect dy] / $dbu / $dbu }
}

# FLOORPLAN
set die_area [rect_area [$block getDieArea] $dbu]
set core_area [rect_area [$block getCoreArea] $dbu]

# CELLS
# Cells without signal pins (fillers, decaps, taps) are counted apart and left
# out of the utilization.
set macros 0
set macro_area 0.0
set cells 0
set cell_area 0.0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
    continue
  }
  set signal 0
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] ni {POWER GROUND} } {
      set signal 1
      break
    }
  }
  if { $signal } {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  } else {
    incr physical
  }
}

puts $report "\[floorplan\]"
puts $report [format "die_area_um2 %.1f" $die_area]
puts $report [format "core_area_um2 %.1f" $core_area]
puts $report [format "cell_area_um2 %.1f" $cell_area]
puts $report [format "macro_area_um2 %.1f" $macro_area]
puts $report [format "utilization_percent %.1f" \
  [expr { 100.0 * ($cell_area + $macro_area) / $core_area }]]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "physical_cells $physical"

# ROUTING
# A signal net with two or more pins and no wire is open.
set nets 0
set open 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr open
  }
}
puts $report "\[routing\]"
puts $report "signal_nets $nets"
puts $report "unrouted_nets $open"
puts $report "design_is_routed [design_is_routed]"

# TIMING
# The worst hold path from an input port is reported apart, because input
# hold is launched at a register of the block's own tree, not at the virtual
# clock.
proc input_hold_slack { corner } {
  set worst ""
  foreach end [find_timing_paths -from [all_inputs -no_clocks] -path_delay min \
                 -corner $corner -group_path_count 1] {
    set slack [get_property $end slack]
    if { $worst eq "" || $slack < $worst } {
      set worst $slack
    }
  }
  if { $worst eq "" } {
    return none
  }
  format %.2f $worst
}

# The reset pins are timed here whatever an earlier step set.
set ::sta_recovery_removal_checks_enabled 1
puts $report "\[timing\]"
puts $report "recovery_removal_checks $::sta_recovery_removal_checks_enabled"
foreach corner $::env(CORNERS) {
  puts $report [format "%s setup_worst_slack_ps %.2f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "%s setup_tns_ps %.2f" $corner \
    [total_negative_slack -max -corner $corner]]
  puts $report [format "%s hold_worst_slack_ps %.2f" $corner [worst_slack -min -corner $corner]]
  puts $report [format "%s hold_tns_ps %.2f" $corner \
    [total_negative_slack -min -corner $corner]]
  puts $report "$corner input_hold_worst_slack_ps [input_hold_slack $corner]"
}
puts $report "\[end\]"
close $report

# WORST PATHS
set paths $::env(REPORTS_DIR)/6_signoff_paths.rpt
close [open $paths w]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 20 \
      -format end >> $paths
    report_checks -path_delay $delay -corner $corner -group_path_count 3 \
      -fields {slew cap fanout} >> $paths
  }
  report_checks -from [all_inputs -no_clocks] -path_delay min -corner $corner \
    -group_path_count 3 -fields {slew cap fanout} >> $paths
}
