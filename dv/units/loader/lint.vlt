`verilator_config
lint_off -rule UNUSEDPARAM -file "*/htd_pkg.sv"

// Power-up value of the reset synchronizer, which the testbench sets
public_flat_rw -module "htd_reset_sync" -var "sync_q"
