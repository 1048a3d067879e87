# CLOCK
# Times are in ps and loads in fF, the units of the ASAP7 libraries. The
# period is 415 MHz, the 53.125 GBd symbol rate divided by 128.
set clk_period 2409
create_clock -name clk -period $clk_period [get_ports clk]

# NEIGHBOUR CLOCK
# The ports are timed against a virtual clock that stands for the registers
# of the neighbouring blocks. In the chip those registers hang on the same
# clock tree as this block's own, so their clock arrives late by about the
# same insertion delay. Timed from an ideal clock at the port instead, every
# input register would see this block's whole insertion delay as hold. The
# source latency is zero while clk is ideal (synthesis, floorplan and
# placement). From clock-tree synthesis on, the layout flow reads
# erx_lane_cts.sdc, which sets it from this block's own tree with a skew
# budget between blocks. Only the reference clock of the port delays below
# changes with it, and their values stay as they were.
create_clock -name clk_peer -period $clk_period
set_clock_latency -source 0 [get_clocks clk_peer]

# PORTS
set in_ports [all_inputs -no_clocks]
set out_ports [all_outputs]

# INPUT DELAYS
# Every input comes from a register of a neighbouring block on the same
# clock (the ADC retiming stage, the APB bridge). The maximum of 40 % of the
# period covers that register's clock-to-output, the route to the lane and
# the clock skew between the two blocks. The minimum of 30 ps is the fastest
# clock-to-output of an ASAP7 flop at the fast corner with no route delay, so
# hold is checked against a direct neighbour.
set_input_delay -clock clk_peer -max [expr {0.4 * $clk_period}] $in_ports
set_input_delay -clock clk_peer -min 30 $in_ports

# OUTPUT DELAYS
# Every output is driven from a register and is captured by a register of the
# neighbouring block (PI and VGA code registers, the PCS, the APB bridge).
# The maximum of 40 % of the period covers the route, the setup time of that
# register and the clock skew. The minimum of -10 ps asks every output to
# hold for 10 ps after the edge, the hold time of an ASAP7 flop at the fast
# corner.
set_output_delay -clock clk_peer -max [expr {0.4 * $clk_period}] $out_ports
set_output_delay -clock clk_peer -min -10 $out_ports

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
set_load 3.9 $out_ports

# EXCEPTIONS
# At the boundary of the lane and of erx_adccal rst_n is asynchronous and
# reaches only the two flops of the reset synchronizer, which clear without a
# clock and release through the synchronizer, so no path from the port has a
# capturing edge to be timed against. A unit's own rst_n is the
# synchronizer's output, so a unit laid out alone keeps its reset release
# timed (recovery and removal).
if {[current_design] in {erx_lane erx_adccal}} {
  set_false_path -from [get_ports rst_n]
}
