`verilator_config

// Power-up value of the reset synchronizer, which Env sets before the first evaluation
public_flat_rw -module "htd_reset_sync" -var "sync_q"
