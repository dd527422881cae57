yosys -import

set root [file dirname [file dirname [file normalize [info script]]]]
cd $root

# LAYOUTS
# The layout of each unit of the top and of each instance cut out of a unit, by instance path.
set layouts {
  u_reset_sync                   htd_reset_sync_NUM_PORTS_2
  u_regs                         htd_regs
  u_llr_loader                   htd_llr_loader
  u_iter_ctrl                    htd_iter_ctrl
  u_qpp_agu                      htd_qpp_agu
  u_perm_net                     htd_perm_net
  u_siso_array                   htd_siso_array
  u_siso_array.g_lane*.u_siso    htd_siso
  u_ext_mem                      htd_ext_mem
  u_ext_mem.u_ext_ram_*          htd_ram_1r1w_DEPTH_768_WIDTH_60
  u_ext_mem.g_hd_buf*.u_hd_ram_* htd_ram_1r1w_DEPTH_24_WIDTH_128
  u_crc                          htd_crc
  u_output                       htd_output
}

proc layouts_of {path} {
  dict values [dict filter $::layouts script {pattern layout} {string match $pattern $path}]
}

proc cells_of {module} {
  lmap cell [split [string trim [tee -q -s result.string select -list $module/c:*]] "\n"] {
    string range $cell [string length $module/] end
  }
}

proc ports_of {module {kind x}} {
  lmap port [split [string trim [tee -q -s result.string select -list $module/$kind:*]] "\n"] {
    string range $port [string length $module/] end
  }
}

proc module_of {module cell} {
  string trim [tee -q -s result.string select -list-mod $module/c:$cell %M]
}

# An instance of a layout refers to a black box with the ports of its RTL module.
set placed {}
proc place {module cell layout} {
  set type [module_of $module $cell]
  blackbox $type
  if {$layout ni $::placed} {
    yosys rename $type $layout
    lappend ::placed $layout
  }
  chtype -set $layout $module/c:$cell
}

# CUT UNITS
# A unit laid out without some of its instances is cut here exactly as in its layout. Its module
# then keeps those instances and holds one instance of the cut layout in place of its own logic,
# wired to them through the cut ports.
proc assemble {path module layout} {
  set cuts [dict create]
  foreach cell [cells_of $module] {
    set found [layouts_of $path.$cell]
    if {[llength $found] > 1} {
      error "$path.$cell: [llength $found] layouts"
    } elseif {[llength $found] == 1} {
      dict set cuts $cell [lindex $found 0]
    }
  }

  yosys copy $module $layout
  lappend ::placed $layout
  set ::env(DESIGN_NAME) $layout
  set ::env(HTD_CUT_MODULES) [lsort -unique [lmap cell [dict keys $cuts] {
    lindex [split [module_of $module $cell] \$] 0
  }]]
  set cut_ports [apply {{script} {source $script; return $cut_ports}} $::root/syn/cut_blocks.tcl]
  set widths [dict create]
  foreach line [split [tee -q -s result.string portlist $layout] "\n"] {
    if {[regexp {^(?:input|output) \[(\d+):0\] (\S+)$} $line -> msb port]} {
      dict set widths $port [expr {$msb + 1}]
    }
  }
  blackbox $layout

  dict for {cell cut} $cuts {
    place $module $cell $cut
  }
  set ports [ports_of $module]
  set outputs [ports_of $module o]
  yosys cd $module
  delete c:* {*}[concat {*}[lmap cut [lsort -unique [dict values $cuts]] {list t:$cut %d}]] p:* m:*
  foreach output $outputs {
    connect -unset $output
  }

  # Yosys adds a cell only through submod, so the layout's instance is made from a placeholder
  # assertion moved into a module of its own, and then retyped. The cleanup in submod would
  # remove the cut instances, whose outputs are not yet connected, so they are kept.
  setattr -set keep 1 c:*
  add -wire placeholder 1
  add -assert placeholder
  submod -name ${layout}_placeholder t:\$assert
  chtype -set $layout c:${layout}_placeholder
  yosys rename ${layout}_placeholder u_shared

  foreach port $ports {
    connect -nomap -port u_shared $port $port
  }
  dict for {pin port} $cut_ports {
    if {![regexp {^(.+)\.([^.]+)$} $pin -> cell cell_port] || ![dict exists $cuts $cell]} {
      error "$path: the cut made port $port for $pin, which has no layout"
    }
    add -wire $port [dict get $widths $port]
    connect -nomap -port $cell $cell_port $port
    connect -nomap -port u_shared $port $port
  }
  yosys cd ..
  yosys rename $module ${layout}_assembly
}

# SOURCES
# The front end reads the RTL as the flow's synthesis does, and keeps every module.
foreach library $::env(HTD_MACRO_LIBS) {
  read_liberty -lib $library
}
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top htd_turbo_decoder \
  {*}$::env(HTD_DEFINES) -f rtl/htd.f -f syn/macros.f
hierarchy -top htd_turbo_decoder

# TOP
foreach cell [cells_of htd_turbo_decoder] {
  set found [layouts_of $cell]
  if {[llength $found] != 1} {
    error "$cell: [llength $found] layouts"
  }
  if {[dict size [dict filter $layouts key $cell.*]] == 0} {
    place htd_turbo_decoder $cell [lindex $found 0]
  } else {
    assemble $cell [module_of htd_turbo_decoder $cell] [lindex $found 0]
    chtype -set [lindex $found 0]_assembly htd_turbo_decoder/c:$cell
  }
}

# Every instance must be of a layout, with every one of its connections a port of the layout.
hierarchy -check -top htd_turbo_decoder
select -assert-none htd_turbo_decoder/c:* *_assembly/c:* %u {*}[concat {*}[lmap layout $placed {
  list t:$layout %d
}]] htd_turbo_decoder/t:*_assembly %d
write_verilog -noattr $::env(HTD_TOP_NETLIST)
