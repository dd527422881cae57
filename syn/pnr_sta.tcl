set report_file $::env(REPORTS_DIR)/htd_pnr_signoff.rpt
set paths_file $::env(REPORTS_DIR)/htd_pnr_signoff_paths.rpt

# The reports of an earlier sign-off are removed first, because the path report is only appended
# to and a run that fails must leave no report for make pnr-report to read.
file delete -force $report_file $paths_file

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] check_setup.tcl]
load_design 6_final.odb 6_final.sdc

# PARASITICS
# OpenRCX extracts the block with the platform's single rules file (rcx_patterns.rules), which has
# no process corners, so the one 6_final.spef is read for both WC and BC.
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1
read_spef $::env(RESULTS_DIR)/6_final.spef

set out [open $report_file w]
puts $out "design [current_design]"

# CONSTRAINT CHECKS
htd_report_check_setup $out

puts $out [format "period_ps %.0f" [sta::time_sta_ui [[lindex [all_clocks] 0] period]]]

# CELLS AND AREA
# Fill, tap and other physical-only cells are left out of the count and the area.
set physical_only [find_physical_only_masters]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area_um2 %.2f" $area]

# ROUTING
# A net is unrouted when OpenROAD finds no wire on it, and open when the resistor network that
# OpenRCX extracted from its wires misses a load pin, which OpenSTA reports as a partially
# annotated driver. A net routed to only some of its pins has wires, so only the second check
# finds it.
utl::redirectStringBegin
set routed [design_is_routed -verbose]
set routed_text [utl::redirectStringEnd]
set unrouted_nets {}
foreach {line name} [regexp -all -line -inline {^\[WARNING ODB-0232\] Net (.+) is not routed\.$} \
    $routed_text] {
  lappend unrouted_nets $name
}
if {$routed != ([llength $unrouted_nets] == 0)} {
  error "design_is_routed returned $routed and listed [llength $unrouted_nets] unrouted nets"
}

sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set annotation_text [sta::redirect_string_end]
if {![regexp {(?:^|\n)Found (\d+) partially unannotated drivers\.\n(.*)$} $annotation_text -> \
    open_count open_text]} {
  error "report_parasitic_annotation gave no count of partially annotated drivers"
}
set open_nets {}
foreach line [split [string trimright $open_text "\n"] "\n"] {
  if {[regexp {^ (\S+)$} $line -> driver]} {
    lappend open_nets [list $driver]
  } elseif {[regexp {^  (\S+)$} $line -> load] && [llength $open_nets] > 0} {
    lset open_nets end [concat [lindex $open_nets end] [list $load]]
  } else {
    error "cannot read this line of report_parasitic_annotation: $line"
  }
}
if {[llength $open_nets] != $open_count} {
  error "report_parasitic_annotation counted $open_count partially annotated drivers and listed\
    [llength $open_nets]"
}

foreach name $unrouted_nets {
  puts $out "unrouted_net $name"
}
puts $out "unrouted_nets [llength $unrouted_nets]"
foreach entry $open_nets {
  puts $out "open_net [join $entry]"
}
puts $out "open_nets $open_count"

# TIMING PER CORNER
# Setup and hold include the recovery and removal checks of the asynchronous clears.
foreach corner $::env(CORNERS) {
  set key [string tolower $corner]
  puts $out [format "setup_ws_%s_ps %.1f" $key [sta::worst_slack -corner $corner -max]]
  puts $out [format "setup_tns_%s_ps %.1f" $key [sta::total_negative_slack -corner $corner -max]]
  puts $out [format "hold_ws_%s_ps %.1f" $key [sta::worst_slack -corner $corner -min]]
  puts $out [format "hold_tns_%s_ps %.1f" $key [sta::total_negative_slack -corner $corner -min]]
  report_checks -corner $corner -path_delay max -group_path_count 3 \
    -fields {fanout cap slew} -format full_clock_expanded >> $paths_file
  report_checks -corner $corner -path_delay min -group_path_count 3 \
    -fields {fanout cap slew} -format full_clock_expanded >> $paths_file
}

# CLOCK INSERTION DELAY
# Earliest and latest arrival of the rising clock edge at a register or macro of the block. The
# earliest one at the fast corner bounds the minimum input delay of the units this block drives.
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -scenes $corner -digits 2
  set latency_text [sta::redirect_string_end]
  if {![regexp {rise -> rise.*?\n\s*([0-9.]+)\s+([0-9.]+) latency\n} $latency_text -> earliest latest]} {
    error "no clock latency at corner $corner"
  }
  puts $out "clock_latency_[string tolower $corner]_ps $earliest $latest"
}

puts $out "setup_violations [sta::endpoint_violation_count max]"
puts $out "hold_violations [sta::endpoint_violation_count min]"

# RESET INPUT
# In a unit, rst_n is the synchronized reset and its worst paths end on the asynchronous clears
# (recovery and removal) or on the few data pins it feeds. At the top it is not timed, and a
# RAM block has no reset.
set reset_ports [get_ports -quiet rst_n]
foreach delay {max min} {
  set path_ends {}
  if {[llength $reset_ports] > 0} {
    set path_ends [find_timing_paths -from $reset_ports -path_delay $delay -group_path_count 1]
  }
  if {[llength $path_ends] == 0} {
    puts $out "reset_${delay}_slack_ps none"
  } else {
    set path_end [lindex $path_ends 0]
    puts $out [format "reset_%s_slack_ps %.1f %s" $delay [sta::time_sta_ui [$path_end slack]] \
      [string map {" " "_"} [get_full_name [get_property $path_end endpoint]]]]
  }
}

# ELECTRICAL
puts $out "max_slew_violations [sta::max_slew_violation_count]"
puts $out "max_cap_violations [sta::max_capacitance_violation_count]"
puts $out "end"
close $out
