# CLOCK TREE INSERTION DELAY
# Earliest and latest arrival of clk at the register clock pins per corner.
# 4_erx_insertion.txt gives the rising-edge figures, one line per corner, in
# the form that erx_lane_cts.sdc reads.
set report [open $::env(REPORTS_DIR)/4_erx_clock_latency.rpt w]
set figures [open $::env(REPORTS_DIR)/4_erx_insertion.txt w]
foreach corner $::env(CORNERS) {
  set text [sta::redirect_string_begin; report_clock_latency -clocks [get_clocks clk] -scenes [sta::find_scene $corner] -digits 1; sta::redirect_string_end]
  puts $report "corner $corner"
  puts $report $text
  if {![regexp {rise -> rise\n.*?-{15}\n\s*([-\d.]+)\s+([-\d.]+) latency\n} $text -> earliest latest]} {
    error "pnr_cts_post.tcl: no rising-edge latency of clk at $corner"
  }
  puts $figures "$corner $earliest $latest"
}
close $report
close $figures
