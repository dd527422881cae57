source [file join [file dirname [file normalize [info script]]] repair_timing.tcl]

# SLEW AFTER TIMING REPAIR
# Detailed placement moves the hold buffers of a timing repair up to about 40 um to legal sites,
# and the flow repairs slew and capacitance only before the timing repair, so a moved buffer keeps
# the slew of its longer net into detailed routing. The design is legalized after each timing
# repair and its slew and capacitance repaired again, and the flow then legalizes the new buffers.
rename repair_timing_helper htd_common_repair_timing_helper
proc repair_timing_helper { args } {
  htd_common_repair_timing_helper {*}$args
  if {[grt::have_routes]} {
    global_route -start_incremental
    detailed_placement
    global_route -end_incremental
    estimate_parasitics -global_routing
  } else {
    detailed_placement
    estimate_parasitics -placement
  }
  repair_design_helper
}
