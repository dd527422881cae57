# The six register files of the 768 x 60 extrinsic RAM are placed in one row across the top of the
# core, all in R0. Their clock pins then lie on one line close to the clock input, so the clock
# tree reaches them over short wires, and each pin edge faces its own channel.
set macro_x 9.0
set macro_y 57.0
set macro_pitch 14.5
set expected_rows {0 1 2 3 4 5}

set placed_rows {}
set other_macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {[regexp {g_row\D*(\d+)} [$inst getName] -> row]} {
    place_macro -macro_name [$inst getName] -orientation R0 \
      -location [list [expr {$macro_x + $row * $macro_pitch}] $macro_y]
    lappend placed_rows $row
  } else {
    lappend other_macros [$inst getName]
  }
}

# PLACEMENT CHECK
# A macro left to the macro placer would break the single row, so the block must hold one macro
# for each row and no other.
if {[lsort -integer $placed_rows] ne $expected_rows || [llength $other_macros] > 0} {
  error "expected one macro on each of rows {$expected_rows} and no other, found rows\
    {[lsort -integer $placed_rows]} and other macros {$other_macros}"
}
puts "placed [llength $placed_rows] register files in one row"
