source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1
read_spef $::env(RESULTS_DIR)/6_final.spef

# Minimum and maximum times of both transitions over every launching clock edge, read from the
# text of report_arrival or report_required at one corner. Untimed entries print as ---.
proc port_times { command port corner } {
  sta::redirect_string_begin
  $command -scene $corner -digits 2 $port
  set text [sta::redirect_string_end]
  set minimums {}
  set maximums {}
  foreach line [split [string trim $text] "\n"] {
    if {$line eq ""} {
      continue
    }
    set pattern {^\(\S+ [\^v]\) r (\S+):(\S+) f (\S+):(\S+)$}
    if {![regexp $pattern $line -> rise_min rise_max fall_min fall_max]} {
      error "[get_name $port]: cannot parse $command line: $line"
    }
    foreach value [list $rise_min $fall_min] {
      if {$value ne "---"} {
        lappend minimums $value
      }
    }
    foreach value [list $rise_max $fall_max] {
      if {$value ne "---"} {
        lappend maximums $value
      }
    }
  }
  return [list $minimums $maximums]
}

proc extreme { function values } {
  if {[llength $values] == 0} {
    return none
  }
  return [format %.2f [tcl::mathfunc::$function {*}$values]]
}

set out [open $::env(REPORTS_DIR)/htd_pnr_interfaces.rpt w]
puts $out "design [current_design]"
puts $out [format "period_ps %.0f" [sta::time_sta_ui [[lindex [all_clocks] 0] period]]]

# OUTPUTS
# Latest arrival at WC and earliest at BC.
foreach port [all_outputs] {
  set latest [extreme max [lindex [port_times report_arrival $port WC] 1]]
  set earliest [extreme min [lindex [port_times report_arrival $port BC] 0]]
  puts $out "output [get_name $port] $latest $earliest"
}

# INPUTS
# The input delays, and the latest and earliest arrivals that every path from the port still
# meets, which are its required times (latest at WC, earliest at BC). An input that reaches no
# endpoint reports a required time of zero, so it is written as untimed instead.
array set outputs {}
foreach port [all_outputs] {
  set outputs([get_name $port]) 1
}
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  set late_budget [extreme max [lindex [port_times report_arrival $port WC] 1]]
  set early_budget [extreme min [lindex [port_times report_arrival $port BC] 0]]
  set endpoints [get_fanout -from $port -flat -endpoints_only]
  if {[llength $endpoints] == 0} {
    puts $out "input $name $late_budget none $early_budget none 0"
    continue
  }
  set latest [extreme min [lindex [port_times report_required $port WC] 1]]
  set earliest [extreme max [lindex [port_times report_required $port BC] 0]]

  # Feed-through to an output
  set through 0
  foreach endpoint $endpoints {
    if {[info exists outputs([get_full_name $endpoint])]} {
      set through 1
      break
    }
  }
  puts $out "input $name $late_budget $latest $early_budget $earliest $through"
}

puts $out "end"
close $out
