set clk_period 2604
set io_budget 0.4

create_clock -name clk -period $clk_period [get_ports clk]

# PORT ENVIRONMENT
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# IO BUDGET
# The logic outside the block may use up to 40% of the period (1042 ps) before every input and
# after every output. No hold margin is assumed after the outputs, so their minimum delay is zero.
set io_max [expr {$clk_period * $io_budget}]
set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min 0 -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# INPUT HOLD BUDGET
# A data input of a unit is driven by a flop of another unit on the same clock tree, so it cannot
# change before the clock reaches that flop and the flop switches. Its minimum delay is the sum of
# two lower bounds, both at the fast corner:
# - 32.22 ps, the fastest clock-to-output of a flop in the BC Liberty of the ASAP7 sequential
#   cells (DFFHQNx1_ASAP7_75t_R, CLK rise to QN fall, 5 ps clock slew and 0.72 fF load, the
#   smallest entry of the table)
# - 22.90 ps, the earliest clock arrival in the final report of the single-port htd_reset_sync
#   (clock_latency_bc_ps), the smallest of the blocks whose flops drive other units
# The two-port synchronizer reaches its first flop at 22.78 ps, 0.12 ps earlier. The constraint is
# kept, and make pnr-interfaces checks hold at the real arrivals of every connection.
# The decoder's own ports (APB, LLR and hard-decision streams) are driven from outside the IP,
# and rst_n is checked for recovery and removal from the edge itself, so these keep zero.
set flop_clock_to_q_min 32.22
set clock_insertion_min 22.90
set io_min [expr {$flop_clock_to_q_min + $clock_insertion_min}]
set unit_inputs {}
foreach port [all_inputs -no_clocks] {
  if {![regexp {^(rst_n|apb_.*|llr_t.*|hard_tready)$} [get_name $port]]} {
    lappend unit_inputs $port
  }
}
if {[llength $unit_inputs] > 0} {
  set_input_delay -min $io_min -clock clk $unit_inputs
}

# RESET
# Where the block holds the reset synchronizer, rst_n is asynchronous to clk and reaches only the
# synchronizer's asynchronous clears, so paths from it are not timed. In a unit, rst_n is the
# synchronized reset and keeps its input delays, so recovery and removal checks time it.
if {[llength [get_cells -quiet u_reset_sync*]] > 0} {
  set_false_path -from [get_ports rst_n]
}
