`verilator_config

// TESTBENCH, CHECKERS AND COVER MODULE
// Only the files of rtl/htd.f are measured. The cover module keeps its cover property points,
// which coverage_off leaves in place.
coverage_off -file "*dv/tb/*.sv"
coverage_off -file "*rtl/checkers/*.sv"
coverage_off -file "*dv/coverage/*.sv"

// EXCLUSIONS
// Each range ends in the source text of its first line. The report fails when that text has
// moved, because Verilator would silently drop whatever now sits in the range.

// The pass state register is only ever loaded with named states, so the default arm cannot be
// entered. It is kept to leave the unused encodings.
coverage_off -file "*rtl/htd_crc_second_pass.sv" -lines 137-139  // default:

// Every encoding of the one-bit controller state is a named state, so the default arm is dead
// code.
coverage_off -file "*rtl/htd_iter_ctrl.sv" -lines 247-249  // default:

// Every encoding of the two-bit output state is a named state, so the default arm is dead code.
coverage_off -file "*rtl/htd_output.sv" -lines 186-188  // default:
