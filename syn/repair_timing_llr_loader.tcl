source [file join [file dirname [file normalize [info script]]] repair_timing.tcl]

# SLEW AFTER TIMING REPAIR
# The flow repairs slew and capacitance before it repairs timing, so the nets that timing repair
# and the placement after it leave too long keep their slew into detailed routing. The design is
# repaired again after each timing repair, and the flow then legalizes the new buffers.
rename repair_timing_helper htd_common_repair_timing_helper
proc repair_timing_helper { args } {
  htd_common_repair_timing_helper {*}$args
  repair_design_helper
}
