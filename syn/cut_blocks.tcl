# BLOCK CUT
# The modules in HTD_CUT_MODULES are black boxes here and are laid out as blocks of their own.
# Every connection to one of their instances becomes a port of this block, named after the
# instance and its port, and the clock feed-through to each instance is dropped.
yosys cd $::env(DESIGN_NAME)
foreach module $::env(HTD_CUT_MODULES) {
  expose -evert t:$module
}
set ports [tee -q -s result.string select -list x:*.*]
foreach path [split [string trim $ports] "\n"] {
  set name [lindex [split $path /] end]
  if {[regexp {\.clk$} $name]} {
    delete -port w:$name
    continue
  }
  yosys rename $name [string trim [regsub -all {[^A-Za-z0-9]+} $name _] _]
}
yosys cd ..
