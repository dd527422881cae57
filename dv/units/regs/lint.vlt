`verilator_config
lint_off -rule UNUSEDPARAM -file "*/htd_pkg.sv"
