# CLOCK TREE INSERTION DELAY
# Earliest and latest arrival of clk at the register clock pins per corner,
# the figures that erx_lane_cts.sdc takes for the neighbour's latency.
set report [open $::env(REPORTS_DIR)/4_erx_clock_latency.rpt w]
foreach corner $::env(CORNERS) {
  puts $report "corner $corner"
  puts $report [sta::redirect_string_begin; report_clock_latency -clocks [get_clocks clk] -scenes [sta::find_scene $corner] -digits 1; sta::redirect_string_end]
}
close $report
