# LANE CUT
# The lanes are black boxes here. Their connections become ports of the shared part, named
# lane<index>_<port>, and the clock feed-through to each lane is dropped.
yosys cd htd_siso_array
expose -evert t:htd_siso
delete -port w:*.u_siso.clk
set lane_ports [tee -q -s result.string select -list x:*.u_siso.*]
foreach path [split [string trim $lane_ports] "\n"] {
  set name [lindex [split $path /] end]
  if {![regexp {^g_lane\[(\d+)\]\.u_siso\.(\w+)$} $name -> lane port]} {
    error "unexpected lane port $name"
  }
  yosys rename $name lane${lane}_$port
}
yosys cd ..
