# The eight channel-buffer RAMs take 22,300 um2 of the 25,800 um2 of the block. At 40% the macro
# placer spread them over a 254 um core, the clock reached them about 100 ps after the registers
# at the fast corner, and hold repair inserted 8,357 buffers on 1,303 endpoints. The core is
# sized at 65% instead, and the RAMs are placed by hand in two rows with the logic between them.
# At 70% and an aspect ratio of 1.2 the band between the rows was 33.5 um high, and the hold
# buffers on the inputs at its ends could not all be placed. A ratio of 1.3 gives a band of
# about 50 um with the same channels.
export CORE_UTILIZATION = 65
export CORE_ASPECT_RATIO = 1.3
export MACRO_PLACEMENT_TCL = $(HTD_ROOT)/syn/macros_llr_loader.tcl
export PRE_IO_PLACEMENT_TCL = $(HTD_ROOT)/syn/pins_llr_loader.tcl

# The RAM clock pins sit at the far ends of the channels and see the clock about 150 ps after
# most registers at the fast corner, so the 1,100 write paths into the RAMs meet hold only through
# padding, and the last hold repair is before detailed routing. Hold repair aims at 10 ps so that
# the change of parasitics in detailed routing, which took 9 ps in htd_siso, leaves them positive.
export HOLD_SLACK_MARGIN = 10

# Detailed routing changes the parasitics of paths that the repairs after global routing leave
# just inside their limits, and the third layout missed setup at WC by 11.4 ps and max slew on 34
# pins after it, so both repairs aim inside the limits by a margin.
export SETUP_SLACK_MARGIN = 30
export SLEW_MARGIN = 20

# The fourth layout, with the margins above, still missed max slew on 2 pins, of a gate that
# drives loads 100 um away after timing repair and the placement after it.
# syn/repair_timing_llr_loader.tcl repairs slew and capacitance again after each timing repair.
# config.mk sets both repair hooks after it reads this file, so they are set here with override.
override export PRE_CTS_TCL = $(HTD_ROOT)/syn/repair_timing_llr_loader.tcl
override export PRE_GLOBAL_ROUTE_TCL = $(HTD_ROOT)/syn/repair_timing_llr_loader.tcl
