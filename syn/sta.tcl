source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] check_setup.tcl]
load_design 1_synth.odb 1_synth.sdc

set corner WC
set path_count 30
set report_file $::env(REPORTS_DIR)/htd_sta_wc.rpt
set paths_file $::env(REPORTS_DIR)/htd_sta_wc_paths.rpt

# The synchronized reset net is not buffered before placement, so its recovery and removal
# checks are left to the placed design. Only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

# CELL COUNTS
set instances 0
set macros 0
set flops 0
set latches 0
set unit_regs [dict create]
set block_flops [dict create]
set block_macros [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [[$inst getMaster] getName]
  incr instances
  set kind cells
  if {[regexp {^fake} $master]} {
    set kind macros
  } elseif {[regexp {^(DFF|SDF)} $master]} {
    set kind flops
  }

  # Per-block counts, at the top units and one level below. Yosys names the combinational cells
  # of a flattened design without their hierarchy, so only flops and macros can be placed.
  set path [split [$inst getName] .]
  set blocks [list [lindex $path 0]]
  if {[llength $path] > 2} {
    lappend blocks [join [lrange $path 0 1] .]
  }
  foreach block $blocks {
    if {$kind eq "flops"} {
      dict incr block_flops $block
    } elseif {$kind eq "macros"} {
      dict incr block_macros $block
    }
  }

  if {$kind eq "macros"} {
    incr macros
  } elseif {$kind eq "flops"} {
    incr flops
  } elseif {[regexp {^(DHL|DLL)} $master]} {
    incr latches
  } else {
    continue
  }
  set unit [lindex [split [$inst getName] .] 0]
  if {![string match u_* $unit]} {
    set unit unnamed
  }
  dict lappend unit_regs $unit [sta::find_instance [$inst getName]]
}

# PATH HELPERS
proc pin_owner {pin} {
  if {[$pin is_top_level_port]} {
    return ""
  }
  return [get_full_name [$pin instance]]
}

# Cells between the start and end points, each counted once.
proc path_levels {path_end} {
  set points [get_property $path_end points]
  set first [pin_owner [get_property [lindex $points 0] pin]]
  set last [pin_owner [get_property [lindex $points end] pin]]
  set cells {}
  foreach point $points {
    set owner [pin_owner [get_property $point pin]]
    if {$owner ne "" && $owner ne $first && $owner ne $last} {
      dict set cells $owner 1
    }
  }
  return [dict size $cells]
}

proc path_line {label path_end} {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set slack [sta::time_sta_ui [$path_end slack]]
  set arrival [sta::time_sta_ui [$path_end data_arrival_time]]
  return [format "%s slack %.1f arrival %.1f levels %d from %s to %s" $label $slack $arrival \
    [path_levels $path_end] [string map {" " "_"} $start] [string map {" " "_"} $end]]
}

set out [open $report_file w]
puts $out "corner $corner"
puts $out [format "period_ps %.0f" [sta::time_sta_ui [[lindex [all_clocks] 0] period]]]
puts $out "instances $instances"
puts $out "macros $macros"
puts $out "flops $flops"
puts $out "latches $latches"

# CONSTRAINT CHECKS
htd_report_check_setup $out

# RESET NET PATHS
# The synchronized reset drives only asynchronous clears, whose recovery and removal checks wait
# for the placed design with its buffered reset net. The synchronizer stages reach data pins only
# inside the synchronizer (the next stage and the in-service flags), and those paths are timed.
set reset_sources {}
foreach reg [dict get $unit_regs u_reset_sync] {
  if {[string match "*sync_q*" [get_full_name $reg]]} {
    lappend reset_sources $reg
  }
}
set reset_ends [sta::find_timing_paths -corner $corner -path_delay max -from $reset_sources \
  -group_path_count 1000 -endpoint_path_count 1 -unique_paths_to_endpoint]
puts $out "reset_data_endpoints [llength $reset_ends]"
report_checks -corner $corner -path_delay max -from $reset_sources -group_path_count 1 \
  -fields {fanout cap slew} -format full > $paths_file

# SUMMARY
puts $out [format "worst_setup_slack_ps %.1f" [sta::worst_slack -corner $corner -max]]
puts $out [format "tns_ps %.1f" [sta::total_negative_slack -corner $corner -max]]
puts $out "failing_endpoints [sta::endpoint_violation_count max]"

# CRITICAL PATHS
set rank 0
foreach path_end [sta::find_timing_paths -corner $corner -path_delay max \
  -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack] {
  incr rank
  puts $out [path_line "path $rank" $path_end]
}
report_checks -corner $corner -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout cap slew} -format full >> $paths_file

# WORST PATH PER UNIT
dict set unit_regs port {}
foreach unit [lsort [dict keys $unit_regs]] {
  if {$unit eq "port"} {
    set ends [all_outputs]
  } else {
    set ends [dict get $unit_regs $unit]
  }
  set path_ends [sta::find_timing_paths -corner $corner -path_delay max -to $ends \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $path_ends] == 0} {
    puts $out "unit $unit none"
  } else {
    puts $out [path_line "unit $unit" [lindex $path_ends 0]]
    report_checks -corner $corner -path_delay max -to $ends -group_path_count 1 \
      -fields {fanout cap slew} -format full >> $paths_file
  }
}

# BLOCK BREAKDOWN
foreach block [lsort -unique [concat [dict keys $block_flops] [dict keys $block_macros]]] {
  set block_flop_count 0
  if {[dict exists $block_flops $block]} {
    set block_flop_count [dict get $block_flops $block]
  }
  set block_macro_count 0
  if {[dict exists $block_macros $block]} {
    set block_macro_count [dict get $block_macros $block]
  }
  # Groups under 50 are left out to keep the table to the units and their larger parts. In the S=4
  # build these are the reset synchronizer, the loader's placement control, the extrinsic RAMs and
  # the NII store (five or six macros each) and the ten flops that Yosys named without their
  # hierarchy. The totals at the top of the report count them all.
  if {$block_flop_count + $block_macro_count < 50} {
    continue
  }
  puts $out [format "block %s flops %d macros %d" [string map {" " "_"} $block] \
    $block_flop_count $block_macro_count]
}
puts $out "end"
close $out
