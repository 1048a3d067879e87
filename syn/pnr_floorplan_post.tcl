if {[llength [get_ports -quiet rst_n]] > 0} {
  unset_path_exceptions -from [get_ports rst_n]
  if {[current_design] eq "erx_lane"} {
    set_false_path -from [get_ports rst_n]
  }
}
