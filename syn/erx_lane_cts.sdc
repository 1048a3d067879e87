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

# The insertion delays (ps, rising edge, register and macro clock pins) are
# read from ERX_CTS_INSERTION, one line per corner of corner name, earliest
# and latest. make pnr writes that file from a tree built on the same
# placement with no timing repair, the run made with ERX_CTS_MEASURE=1.
if {[info exists ::env(ERX_CTS_MEASURE)] && $::env(ERX_CTS_MEASURE)} {
  set hold_latency 0
  set setup_latency 0
} elseif {[info exists ::env(ERX_CTS_INSERTION)] && [file exists $::env(ERX_CTS_INSERTION)]} {
  set earliest {}
  set latest {}
  set handle [open $::env(ERX_CTS_INSERTION)]
  foreach line [split [read $handle] "\n"] {
    if {[llength $line] == 0} {
      continue
    }
    if {[llength $line] != 3 || ![string is double [lindex $line 1]] || ![string is double [lindex $line 2]]} {
      error "erx_lane_cts.sdc: unparsed line '$line' in $::env(ERX_CTS_INSERTION)"
    }
    lappend earliest [lindex $line 1]
    lappend latest [lindex $line 2]
  }
  close $handle
  if {[llength $earliest] != [llength $::env(CORNERS)]} {
    error "erx_lane_cts.sdc: $::env(ERX_CTS_INSERTION) does not give every corner"
  }
  set hold_latency [expr {[tcl::mathfunc::min {*}$earliest] - $skew_budget}]
  set setup_latency [expr {[tcl::mathfunc::max {*}$latest] + $skew_budget}]
} else {
  error "erx_lane_cts.sdc: no insertion delays for [current_design] (ERX_CTS_INSERTION)"
}
set_clock_latency -source -min $hold_latency [get_clocks clk_peer]
set_clock_latency -source -max $setup_latency [get_clocks clk_peer]
