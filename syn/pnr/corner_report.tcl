# figures for scripts/pnr_report.py, after extraction
set report [open $::env(REPORTS_DIR)/6_block.rpt w]

# logic cells, without fill, decap (spacers) and antenna diodes
set cells 0
set area 0.0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master getType] == "CORE" } {
    incr cells
    set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  }
}
puts $report "cells $cells"
puts $report "area [format %.1f $area]"
puts $report "macros $macros"

foreach corner $::env(CORNERS) {
  puts $report "setup $corner [sta::worst_slack -corner $corner -max]"
  puts $report "hold $corner [sta::worst_slack -corner $corner -min]"
}

# a signal net with a driver and a load but no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

source [file join [file dirname $::env(POST_FINAL_REPORT_TCL)] power_grid.tcl]
bz_power_grid_check $report
close $report

foreach corner $::env(CORNERS) {
  foreach path_delay {max min} {
    puts "worst $path_delay path, corner $corner"
    report_checks -corner $corner -path_delay $path_delay -format full_clock_expanded
  }
}
