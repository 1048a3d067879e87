suppress_msg 1212

set corner $::env(STA_CORNER)
set out_dir $::env(STA_OUT)
set path_count 5

# DESIGN
foreach lib $::env(STA_LIBERTY) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# The synchronized reset reaches every flop through one unbuffered net until
# layout builds its tree, so recovery and removal wait for the layout run.
set sta_recovery_removal_checks_enabled 0

# ENDPOINTS BY UNIT
# A path belongs to the unit that holds its endpoint, and paths into output
# ports form a group of their own.
set unit_cells [dict create]
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  set slash [string first / $name]
  set unit [expr {$slash < 0 ? "top" : [string range $name 0 [expr {$slash - 1}]]}]
  dict lappend unit_cells $unit $cell
}

proc signature { pin } {
  regsub -all {\[[0-9]+\]} [get_full_name $pin] {[*]} text
  regsub -all {_[0-9]+_} $text {_*_} text
  return $text
}

# One path per shape is kept, so a path repeated in every symbol slice shows
# once and the next distinct path follows it.
proc worst_paths { delay targets count } {
  set ends [find_timing_paths -path_delay $delay -to $targets \
    -group_path_count 2000 -endpoint_path_count 1 -sort_by_slack]
  set seen [dict create]
  set kept {}
  foreach end $ends {
    set key "[signature [get_property $end startpoint]] [signature [get_property $end endpoint]]"
    if { ![dict exists $seen $key] } {
      dict set seen $key 1
      lappend kept $end
      if { [llength $kept] >= $count } {
        break
      }
    }
  }
  return [list [llength $ends] $kept]
}

# REPORTS
set report_options {-format full -digits 1 -fields {slew fanout}}
sta::parse_report_path_options report_checks report_options full 0
set summary [open $out_dir/sta_$corner.txt w]
set paths [open $out_dir/paths_$corner.txt w]
puts $summary "corner $corner"

set groups [dict create]
dict for {unit cells} $unit_cells {
  dict set groups $unit $cells
}
dict set groups ports [all_outputs]

# Pipeline stages that the architecture requires to fit one cycle at the slow
# corner, each named by the registers that end it. A flattened level joins
# its name with a dot and a kept one with a slash, so either is matched.
set stage_patterns {
  acs_stage     {u_mlse/gen_window*?gen_stage*}
  slicer_prefix {u_ffe/u_slicer?slc_d\[* u_ffe/u_slicer?slc_u\[* u_ffe/u_slicer?slc_carry*}
  pd_sum        {u_cdr/u_pd?cdr_z_s8* u_cdr/u_pd?cdr_pd_s8* u_cdr/u_pd?cdr_trans_s8* u_cdr/u_err?cdr_err_s8*}
  loop_filter   {u_cdr/u_loop?*}
}
set stage_cells [dict create]
dict for {stage patterns} $stage_patterns {
  dict set stage_cells $stage {}
}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  dict for {stage patterns} $stage_patterns {
    foreach pattern $patterns {
      if { [string match $pattern $name] } {
        dict lappend stage_cells $stage $cell
        break
      }
    }
  }
}

dict for {unit targets} $groups {
  foreach delay {max min} {
    lassign [worst_paths $delay $targets $path_count] total kept
    if { [llength $kept] == 0 } {
      puts $summary "unit $unit $delay none"
      continue
    }
    set worst [get_property [lindex $kept 0] slack]
    puts $summary [format "unit %s %s %.1f" $unit $delay $worst]
    foreach end $kept {
      puts $paths "### unit $unit $delay"
      sta::redirect_string_begin
      sta::report_path_end $end
      puts $paths [sta::redirect_string_end]
    }
  }
}

dict for {stage targets} $stage_cells {
  if { [llength $targets] == 0 } {
    puts $summary "stage $stage max none"
    continue
  }
  lassign [worst_paths max $targets 1] total kept
  set end [lindex $kept 0]
  puts $summary [format "stage %s max %.1f" $stage [get_property $end slack]]
  puts $paths "### stage $stage max"
  sta::redirect_string_begin
  sta::report_path_end $end
  puts $paths [sta::redirect_string_end]
}

# SOFT RESET TREE
# Paths that start at a registered copy of the soft reset, found by the
# instance name that erx_lane, erx_ffe and erx_mlse give every copy.
set soft_cells {}
foreach cell [all_registers -cells] {
  if { [string match {*u_soft_rst*} [get_full_name $cell]] } {
    lappend soft_cells $cell
  }
}
if { [llength $soft_cells] == 0 } {
  puts $summary "stage soft_reset_tree max none"
} else {
  set end [lindex [find_timing_paths -path_delay max -from $soft_cells \
    -group_path_count 1 -sort_by_slack] 0]
  puts $summary [format "stage soft_reset_tree max %.1f" [get_property $end slack]]
  puts $paths "### stage soft_reset_tree max"
  sta::redirect_string_begin
  sta::report_path_end $end
  puts $paths [sta::redirect_string_end]
}

puts $summary "end"
close $summary
close $paths
