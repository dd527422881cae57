# The extrinsic RAM has six macros in little logic, so its die is sized for the macros.
# The macro placer split its register files into two rows, and the clock leaves that spanned both
# put 180 ps of clock latency on them at the fast corner, so they are placed in one row by hand.
export CORE_UTILIZATION = 20
export MACRO_PLACEMENT_TCL = $(HTD_ROOT)/syn/macros_ram_768x60.tcl

# The inputs go straight to the write ports of six register files, whose 50 ps hold time and
# heavily loaded clock pins need about 100 ps of padding on each input at the fast corner. Hold
# repair took 995 buffers, near the 1,036 that the 50% limit allowed in the block, so the limit is
# the resizer's largest, 100%.
export HTD_HOLD_BUFFER_PERCENT = 100
