# HOLD BUFFER LIMIT
# Inputs have a zero minimum delay against the ideal clock edge, so every input that reaches a
# register directly is padded by about the clock tree latency. A block with wide registered inputs
# (htd_crc takes two 128-bit hard-decision words) needs more hold buffers than the resizer's
# default of 20% of the instances, so the limit is raised to 50%.
rename repair_timing_helper htd_stock_repair_timing_helper
proc repair_timing_helper { args } {
  htd_stock_repair_timing_helper {*}$args -max_buffer_percent 50
}
