# RANDOM INITIAL STATE
# The seed follows from the run's name and its testbench seed as in dv/tb/run_tests.py, so that a
# run repeats exactly.
STATE_RESET := +verilator+rand+reset+2
state_seed = $(shell echo $$(( 0x$$(printf '%s' '$(1)' | sha256sum | cut -c1-8) % 2147483646 + 1 )))
state_args = $(STATE_RESET) +verilator+seed+$(call state_seed,$(1))

# The same for a shell loop, as state_seed "name seed"
STATE_SEED_SH = state_seed() { echo $$(( 0x$$(printf '%s' "$$1" | sha256sum | cut -c1-8) % 2147483646 + 1 )); }
