# The six register files of the 768 x 60 extrinsic RAM are placed in one row across the top of the
# core, all in R0. Their clock pins then lie on one line close to the clock input, so the clock
# tree reaches them over short wires, and each pin edge faces its own channel.
set macro_x 9.0
set macro_y 57.0
set macro_pitch 14.5

foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock] && [regexp {g_row\D*(\d+)} [$inst getName] -> row]} {
    place_macro -macro_name [$inst getName] -orientation R0 \
      -location [list [expr {$macro_x + $row * $macro_pitch}] $macro_y]
  }
}
