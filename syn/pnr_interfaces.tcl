source $::env(SCRIPTS_DIR)/load.tcl

# INPUT SLEWS
# In the second pass every input fed by another block is timed at the slews of its drivers. A
# driving cell in the SDC takes precedence over set_input_transition, so the layout's SDC is
# copied without the driving cells of those inputs.
array set input_slews {}
if {[info exists ::env(HTD_INPUT_SLEWS)]} {
  set in [open $::env(HTD_INPUT_SLEWS)]
  foreach line [split [string trim [read $in]] "\n"] {
    if {$line eq ""} {
      continue
    }
    if {![regexp {^(\S+) (\d+\.\d+) (\d+\.\d+)$} $line -> name slowest fastest]} {
      error "$::env(HTD_INPUT_SLEWS): cannot parse line: $line"
    }
    set input_slews($name) [list $slowest $fastest]
  }
  close $in

  set in [open $::env(RESULTS_DIR)/6_final.sdc]
  set sdc [open $::env(RESULTS_DIR)/htd_pnr_interfaces.sdc w]
  foreach line [split [read $in] "\n"] {
    if {[string match set_driving_cell* $line]} {
      if {![regexp {\[get_ports \{?([^\s\}]+)\}?\]$} $line -> name]} {
        error "6_final.sdc: cannot parse driving cell line: $line"
      }
      if {[info exists input_slews($name)]} {
        continue
      }
    }
    puts $sdc $line
  }
  close $in
  close $sdc
  load_design 6_final.odb htd_pnr_interfaces.sdc
} else {
  load_design 6_final.odb 6_final.sdc
}

set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1
read_spef $::env(RESULTS_DIR)/6_final.spef

# Driver slews
foreach name [array names input_slews] {
  lassign $input_slews($name) slowest fastest
  set port [get_ports $name]
  if {[llength $port] != 1 || [get_property $port direction] ne "input"} {
    error "$name: not an input of [current_design]"
  }
  set_input_transition -max $slowest $port
  set_input_transition -min $fastest $port
}

# PORT TIMES
# Minimum and maximum times of both transitions, read from the text of report_arrival or
# report_required at one corner. Untimed entries print as ---. Every line must be launched by the
# rising edge of clk, which is the only edge the check compares across blocks.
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
    set pattern {^\((\S+ [\^v])\) r (\S+):(\S+) f (\S+):(\S+)$}
    if {![regexp $pattern $line -> edge rise_min rise_max fall_min fall_max]} {
      error "[get_name $port]: cannot parse $command line: $line"
    }
    if {$edge ne "clk ^"} {
      error "[get_name $port]: $command at $corner from ($edge), not (clk ^)"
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

# Slowest slew of both transitions at WC and fastest at BC.
proc port_slews { port } {
  set slews {}
  foreach corner {WC BC} {
    sta::redirect_string_begin
    report_slews -scenes $corner -digits 2 $port
    set line [string trim [sta::redirect_string_end]]
    set pattern {^\S+ \^ (\d+\.\d+):(\d+\.\d+) v (\d+\.\d+):(\d+\.\d+)$}
    if {![regexp $pattern $line -> rise_min rise_max fall_min fall_max]} {
      error "[get_name $port]: cannot parse report_slews line: $line"
    }
    if {$corner eq "WC"} {
      lappend slews [format %.2f [expr {max($rise_max, $fall_max)}]]
    } else {
      lappend slews [format %.2f [expr {min($rise_min, $fall_min)}]]
    }
  }
  return $slews
}

proc extreme { function values } {
  if {[llength $values] == 0} {
    return none
  }
  return [format %.2f [tcl::mathfunc::$function {*}$values]]
}

# A port tied in the layout is driven by a tie cell, or its net is a supply net.
proc tied { port } {
  set net [[sta::sta_to_db_port $port] getNet]
  if {$net eq "NULL"} {
    return 0
  }
  if {[$net getSigType] in {POWER GROUND}} {
    return 1
  }
  set drivers [lmap iterm [$net getITerms] {
    if {![$iterm isOutputSignal]} {
      continue
    }
    [[$iterm getInst] getMaster] getName
  }]
  return [expr {[llength $drivers] == 1 && [regexp {^TIE(HI|LO)} [lindex $drivers 0]]}]
}

set out [open $::env(HTD_INTERFACE_REPORT) w]
puts $out "design [current_design]"
puts $out [format "period_ps %.0f" [sta::time_sta_ui [[lindex [all_clocks] 0] period]]]

# OUTPUTS
# Latest arrival at WC and earliest at BC, then the slews. A missing time is written as none
# and fails the check, unless the port is tied.
foreach port [all_outputs] {
  set name [get_name $port]
  if {[tied $port]} {
    puts $out "output $name constant"
    continue
  }
  set latest [extreme max [lindex [port_times report_arrival $port WC] 1]]
  set earliest [extreme min [lindex [port_times report_arrival $port BC] 0]]
  puts $out "output $name $latest $earliest [join [port_slews $port] { }]"
}

# INPUTS
# The input delays, and the latest and earliest arrivals that every path from the port still
# meets, which are its required times (latest at WC, earliest at BC), then the slews the port was
# timed at. An input that reaches no endpoint reports a required time of zero, so it is written
# as unused instead.
array set outputs {}
foreach port [all_outputs] {
  set outputs([get_name $port]) 1
}
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  set endpoints [get_fanout -from $port -flat -endpoints_only]
  if {[llength $endpoints] == 0} {
    puts $out "input $name unused"
    continue
  }
  set late_budget [extreme max [lindex [port_times report_arrival $port WC] 1]]
  set early_budget [extreme min [lindex [port_times report_arrival $port BC] 0]]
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

  set slews [port_slews $port]
  if {[info exists input_slews($name)] && $slews ne $input_slews($name)} {
    error "$name: timed at slews $slews, not the $input_slews($name) that were set"
  }
  puts $out "input $name $late_budget $latest $early_budget $earliest $through [join $slews { }]"
}

puts $out "end"
close $out
