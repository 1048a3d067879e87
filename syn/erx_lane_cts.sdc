# NEIGHBOUR CLOCK LATENCY AFTER CLOCK-TREE SYNTHESIS
# Read by the layout flow right before clock-tree synthesis, on top of
# erx_lane.sdc, and kept in every later stage's SDC. The neighbour's clock is
# taken to arrive within a skew budget of 50 ps of this block's own tree. Its
# early (-min) latency is this block's earliest insertion delay less the
# budget and its late (-max) latency the latest plus the budget, each over
# both corners, because the latency of a virtual clock cannot differ by corner
# in one SDC mode. An input launches early for hold and late for setup. An
# output is captured late for hold and early for setup. Every port check
# therefore takes the harder end, and a neighbour on a balanced tree within
# that skew is never timed more leniently than in the chip.
set skew_budget 50

# Insertion delays in ps of clk at the register and macro clock pins
# (earliest, latest) at WC and BC, rising edge. They are the figures of the
# block's own tree in reports/4_erx_clock_latency.rpt of its layout run, make
# pnr or make pnr-adccal. A block without figures stops the layout at
# clock-tree synthesis, and its figures are then measured on its placement
# with ERX_CTS_MEASURE=1 and SKIP_CTS_REPAIR_TIMING=1.
# - erx_adccal at NSLICE = 128 on RTL 960683a. The earliest pin is the slice
#   RAM macro's clock and the latest an adc_data sample register.
# - erx_seq on RTL d737d8e with a 64 um core. The earliest pin is a Centre
#   step register at WC and a slip register at BC, and the latest an
#   acq_scaled_q register at both. The tree of RTL 945e31f lies within 2 ps
#   of these figures (WC 179.6 to 216.6, BC 110.6 to 138.7), its earliest and
#   latest pins registers of the Centre bins (ctr_bin_q, ctr_m_q).
# - erx_cdr at NSYM = 4 on RTL d4b387d with a 38 um core, before the
#   detector sums were registered as carry-save pairs. The tree of the later
#   RTL lies within 3 ps of these figures (WC 123.0 to 147.7, BC 67.9 to
#   84.4), its earliest pin a pin-slew register and its latest a loop
#   integral register.
set insertion {
  erx_adccal {WC {315.1 431.1} BC {207.7 306.1}}
  erx_seq    {WC {181.0 215.7} BC {112.0 138.5}}
  erx_cdr    {WC {120.3 146.9} BC {65.7 85.7}}
}

set design [current_design]
if {[info exists ::env(ERX_CTS_MEASURE)] && $::env(ERX_CTS_MEASURE)} {
  set hold_latency 0
  set setup_latency 0
} elseif {[dict exists $insertion $design]} {
  set figures [dict get $insertion $design]
  set hold_latency [expr {min([lindex [dict get $figures WC] 0], [lindex [dict get $figures BC] 0]) - $skew_budget}]
  set setup_latency [expr {max([lindex [dict get $figures WC] 1], [lindex [dict get $figures BC] 1]) + $skew_budget}]
} else {
  error "erx_lane_cts.sdc: no insertion delays for $design"
}
set_clock_latency -source -min $hold_latency [get_clocks clk_peer]
set_clock_latency -source -max $setup_latency [get_clocks clk_peer]
