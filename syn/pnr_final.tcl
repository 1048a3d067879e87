# LAYOUT SUMMARY
# Written after the final extraction, for syn/pnr_report.py.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical [find_physical_only_masters]

set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# Nets with two or more pins, and those of them that carry a routed wire
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  set wire [$net getWire]
  if {$wire ne "" && $wire ne "NULL"} {
    incr routed
  }
}

set summary [open $::env(REPORTS_DIR)/6_erx_summary.rpt w]
puts $summary "design $::env(DESIGN_NAME)"
puts $summary "cells $cells"
puts $summary [format "area_um2 %.2f" $area]
puts $summary "nets $nets"
puts $summary "routed_nets $routed"
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $min_max]
    puts $summary [format "%s_%s_ps %.1f" $check $corner [expr {$slack * 1e12}]]
  }
}
close $summary
