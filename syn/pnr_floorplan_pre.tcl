# The reset net is still unbuffered at the floorplan, so its fan-out would
# send the floorplan's timing repair after thousands of flops. Only data pins
# are timed there, and the reset is timed again from placement on.
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}
