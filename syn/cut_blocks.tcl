# BLOCK CUT
# The instances of the modules in HTD_CUT_MODULES are laid out as blocks of their own. Every
# connection to one of them becomes a port of this block, named after the instance and its port,
# and the clock feed-through to each instance is dropped. The front end names a module after each
# instance whose parameters differ from the defaults (htd_ram_1r1w$htd_ext_mem.u_ext_ram_even).
# The port made for each instance pin is kept in cut_ports, which the top's assembly reads.
yosys cd $::env(DESIGN_NAME)
foreach module $::env(HTD_CUT_MODULES) {
  expose -evert t:$module t:$module\$*
}
set ports [tee -q -s result.string select -list x:*.*]
set cut_ports [dict create]
foreach path [split [string trim $ports] "\n"] {
  set name [lindex [split $path /] end]
  if {[regexp {\.clk$} $name]} {
    delete -port w:$name
    continue
  }
  set port [string trim [regsub -all {[^A-Za-z0-9]+} $name _] _]
  yosys rename $name $port
  dict set cut_ports $name $port
}
yosys cd ..
