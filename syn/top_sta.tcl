set work $::env(INTERFACE_WORK)
set layouts $::env(PNR_BLOCKS)
set report_file $work/htd_pnr_interfaces.rpt
set paths_file $work/htd_pnr_interfaces_paths.rpt
file mkdir $work

proc layout_file {layout file} {
  return $::env(PNR_WORK)/results/asap7/$layout/$::env(PNR_CONFIG)/$file
}

# A command whose report holds a warning or an error has failed, as has one that returns false.
proc checked {command} {
  sta::redirect_string_begin
  set code [catch {uplevel 1 $command} result]
  set text [sta::redirect_string_end]
  puts -nonewline $text
  if {$code != 0} {
    puts stderr "error: $result"
    exit 1
  }
  if {$result eq "0" || [regexp -line {^(Warning|Error)} $text]} {
    puts stderr "error: [uplevel 1 [list subst $command]] failed"
    exit 1
  }
}

# LAYOUTS
set missing 0
foreach layout $layouts {
  set files [lmap file {6_final.v 6_final.spef} {
    if {[file isfile [layout_file $layout $file]]} continue
    set file
  }]
  if {[llength $files] > 0} {
    puts stderr "error: $layout: no [join $files { or }] in [file dirname [layout_file $layout 6_final.v]]"
    incr missing
  }
}
if {$missing > 0} {
  puts stderr "error: $missing of [llength $layouts] layouts are missing"
  exit 1
}

# LIBRARIES
define_corners WC BC
foreach corner {WC BC} {
  foreach library $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $library
  }
}

# NETLISTS
# A final netlist names its module after the RTL module, which both RAM layouts share, so every
# netlist is read from a copy that names the module after its layout.
foreach layout $layouts {
  set in [open [layout_file $layout 6_final.v]]
  set netlist [read $in]
  close $in
  if {[regsub -all -line {^module [^\s(]+} $netlist "module $layout" netlist] != 1} {
    puts stderr "error: $layout: the final netlist does not hold exactly one module"
    exit 1
  }
  set out [open $work/$layout.v w]
  puts -nonewline $out $netlist
  close $out
  read_verilog $work/$layout.v
}
read_verilog $::env(HTD_TOP_NETLIST)
checked {link_design -no_black_boxes htd_turbo_decoder}

set out [open $report_file w]
puts $out "design [current_design]"

# PARASITICS
foreach layout $layouts {
  set instances [get_cells -hierarchical -filter "ref_name == $layout" *]
  if {[llength $instances] == 0} {
    puts stderr "error: $layout: no instance in the top"
    exit 1
  }
  foreach instance $instances {
    set path [get_full_name $instance]
    checked {read_spef -path $path [layout_file $layout 6_final.spef]}
    puts $out "instance $path $layout"
  }
}

# CONSTRAINTS
# The ports of the top are constrained as in a unit's layout. Wires between blocks have no
# parasitics, so they are ideal, and the clock is propagated through the tree of each block.
checked {read_sdc $::env(HTD_SDC)}
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1
puts $out [format "period_ps %.0f" [sta::time_sta_ui [[lindex [all_clocks] 0] period]]]

sta::redirect_string_begin
set clean [check_setup -verbose]
puts -nonewline [sta::redirect_string_end]
puts $out "check_setup [expr {$clean ? "clean" : "failed"}]"

# SLACK
# Recovery and removal checks fall in the asynchronous path group, the others in the clock's.
foreach corner {WC BC} {
  foreach {check delay group} {
    setup max clk hold min clk recovery max asynchronous removal min asynchronous
  } {
    set key ${check}_[string tolower $corner]_ps
    set path_ends [find_timing_paths -scenes $corner -path_delay $delay -path_group $group \
      -group_path_count 1]
    if {[llength $path_ends] == 0} {
      puts $out "$key none"
      continue
    }
    set path_end [lindex $path_ends 0]
    puts $out [format "%s %.1f %s %s" $key [sta::time_sta_ui [$path_end slack]] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
    report_checks -scenes $corner -path_delay $delay -path_group $group -group_path_count 5 \
      -fields {slew cap fanout} -format full_clock_expanded >> $paths_file
  }
}
puts $out "end"
close $out
