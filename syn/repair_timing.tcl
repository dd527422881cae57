# HOLD BUFFER LIMIT
# Every input that reaches a register directly is padded by the part of the clock latency that its
# minimum input delay does not cover. A block with wide registered inputs (htd_crc takes two
# 128-bit hard-decision words) needs more hold buffers than the resizer's default of 20% of the
# instances, so the limit is raised to 50%, or to HTD_HOLD_BUFFER_PERCENT where a block sets it.
set ::htd_hold_buffer_percent 50
if {[info exists ::env(HTD_HOLD_BUFFER_PERCENT)]} {
  set ::htd_hold_buffer_percent $::env(HTD_HOLD_BUFFER_PERCENT)
}
rename repair_timing_helper htd_stock_repair_timing_helper
proc repair_timing_helper { args } {
  htd_stock_repair_timing_helper {*}$args -max_buffer_percent $::htd_hold_buffer_percent
}
