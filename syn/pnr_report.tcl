# Sign-off figures of the routed block, run by the flow after its final report

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]

# Cells and area
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $micron / $micron }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
    continue
  }

  # Fill, decap and tap cells have power pins only
  foreach iterm [$inst getITerms] {
    if { [lsearch -exact {SIGNAL CLOCK} [$iterm getSigType]] >= 0 } {
      incr cells
      set cell_area [expr { $cell_area + $area }]
      break
    }
  }
}
puts $report "cells $cells"
puts $report [format "cell_area_um2 %.2f" $cell_area]
puts $report "flops [llength [all_registers -cells]]"
puts $report "macros $macros"
puts $report [format "macro_area_um2 %.2f" $macro_area]

# Signal nets without wires
set nets 0
set unrouted {}
foreach net [$block getNets] {
  if { [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    lappend unrouted [$net getName]
  }
}
puts $report "nets $nets"
puts $report "unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $report "unrouted_net $name"
}

# Worst slack of each corner, with the parasitics the final report extracted
foreach corner $::env(CORNERS) {
  puts $report [format "setup_ws %s %.3f" $corner [sta::worst_slack -max -corner $corner]]
  puts $report [format "hold_ws %s %.3f" $corner [sta::worst_slack -min -corner $corner]]
  puts $report [format "setup_tns %s %.1f" $corner \
    [sta::total_negative_slack -max -corner $corner]]
  puts $report [format "hold_tns %s %.1f" $corner \
    [sta::total_negative_slack -min -corner $corner]]
}
close $report

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -digits 1 \
    > $::env(REPORTS_DIR)/6_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -digits 1 \
    > $::env(REPORTS_DIR)/6_hold_$corner.rpt
}
