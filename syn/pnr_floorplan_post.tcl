if {[llength [get_ports -quiet rst_n]] > 0} {
  unset_path_exceptions -from [get_ports rst_n]
  if {[current_design] in {erx_lane erx_adccal}} {
    set_false_path -from [get_ports rst_n]
  }
}
