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

# Recovery and removal are left out of the unit and stage reports and are
# timed on their own below.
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
  pd_sum        {u_cdr/u_pd?cdr_z_pair_s8* u_cdr/u_pd?cdr_pd_pair_s8* u_cdr/u_pd?cdr_trans_s8* u_cdr/u_err?cdr_err_s8*}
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

# RESET RELEASE
# The synchronizer's output reaches every asynchronously reset register on
# one net, which layout will buffer into a tree. That net's wire and load
# delay is replaced by a figure for the tree, and recovery and removal are
# timed from the synchronizer with everything else as it is.

proc net_loads { pin } {
  set loads {}
  set iterator [[get_nets -of_objects $pin] connected_pin_iterator]
  while { [$iterator has_next] } {
    set load [$iterator next]
    if { ![$load is_hierarchical] && [get_property $load direction] eq "input" } {
      lappend loads $load
    }
  }
  $iterator finish
  return $loads
}

# Walk from the release register through buffers and inverters to the
# register reset and set pins. Any other load stops the run, because the
# figure below would then stand for a net it does not describe.
set async_names [dict create]
foreach pin [all_registers -async_pins] {
  dict set async_names [get_full_name $pin] 1
}
set release_cells [get_cells -quiet -hierarchical *u_rst_sync?release_q*]
set release_nets {}
set release_pins {}
if { [llength $release_cells] == 1 } {
  set pending [get_pins -of_objects $release_cells -filter "direction == output"]
  while { [llength $pending] > 0 } {
    set driver [lindex $pending 0]
    set pending [lrange $pending 1 end]
    set async {}
    set cells {}
    foreach load [net_loads $driver] {
      if { [dict exists $async_names [get_full_name $load]] } {
        lappend async $load
        continue
      }
      set cell [get_cells -of_objects $load]
      if { ![string match {BUF*} [get_property $cell ref_name]]
           && ![string match {INV*} [get_property $cell ref_name]] } {
        error "reset release: [get_full_name $load] is neither a buffer nor a register reset"
      }
      lappend cells $cell
    }
    if { [llength $async] > 0 && [llength $cells] > 0 } {
      error "reset release: [get_full_name $driver] drives resets and logic"
    }
    if { [llength $async] > 0 } {
      lappend release_nets [list $driver $async]
      set release_pins [concat $release_pins $async]
    }
    foreach cell $cells {
      lappend pending [get_pins -of_objects $cell -filter "direction == output"]
    }
  }
}

# The tree is modelled on the one that the layout flow built for erx_seq's
# own rst_n (1,263 registers, five buffer levels). Its slowest branch took
# 541 ps at WC and 276 ps at BC, the nearest registers hung on the first
# buffer at 52 and 25 ps, and the leaf slew was 180 and 69 ps. Recovery takes
# one stage for the cell that drives the net and one per factor of 16 in the
# fan-out, rounded up (four stages at 1,263), at 135 ps per stage at WC and
# 69 ps at BC. Removal takes the driving cell and one buffer at the near
# figures.
# Top-level wires of the full-size die are not in the figure, so the
# recovery slack must leave room for them.
set level_figures {
  WC {max 135 min 52 slew 180}
  BC {max 69 min 25 slew 69}
}
set level [dict get $level_figures $corner]
set release_fanout [llength $release_pins]
set release_levels 1
for {set reach 16} {$reach < $release_fanout} {set reach [expr {$reach * 16}]} {
  incr release_levels
}

# set_assigned_delay looks for every load among every edge of the driver,
# which takes minutes on this net, so the driver's edges are walked once.
proc assign_wire_delay { driver min_max delay } {
  set scene [sta::cmd_scene]
  set iterator [[lindex [$driver vertices] 0] out_edge_iterator]
  while { [$iterator has_next] } {
    set edge [$iterator next]
    if { [sta::timing_role_is_check [$edge role]] } {
      continue
    }
    foreach arc [$edge timing_arcs] {
      sta::set_arc_delay $edge $arc $scene $min_max [sta::time_ui_sta $delay]
    }
  }
  $iterator finish
}

foreach entry $release_nets {
  lassign $entry driver loads
  foreach delay {max min} {
    set figure [dict get $level $delay]
    set levels [expr {$delay eq "max" ? $release_levels : 1}]
    assign_wire_delay $driver $delay [expr {$levels * $figure}]
    set cell [get_cells -of_objects $driver]
    set inputs [get_pins -of_objects $cell -filter "direction == input"]
    if { [get_full_name $cell] eq [get_full_name $release_cells] } {
      set inputs [get_pins -of_objects $cell -filter "is_register_clock == 1"]
    }
    set_assigned_delay -cell -$delay -from $inputs -to $driver $figure
  }
  set_assigned_transition [dict get $level slew] [concat [list $driver] $loads]
}

# Recovery is the max check and removal the min check at a reset pin.
set sta_recovery_removal_checks_enabled 1
puts $summary "reset fanout $release_fanout levels $release_levels"
foreach delay {max min} {
  if { $release_fanout == 0 } {
    puts $summary "reset release $delay none"
    continue
  }
  set end [lindex [find_timing_paths -path_delay $delay -to $release_pins \
    -group_path_count 1 -sort_by_slack] 0]
  puts $summary [format "reset release %s %.1f" $delay [get_property $end slack]]
  puts $paths "### reset release $delay"
  sta::redirect_string_begin
  sta::report_path_end $end
  puts $paths [sta::redirect_string_end]
}

puts $summary "end"
close $summary
close $paths
