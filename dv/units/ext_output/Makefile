ROOT := $(abspath ../../..)
RTL := $(ROOT)/rtl
BUILD ?= $(ROOT)/build/ext_output

RTL_SRCS := \
	$(RTL)/htd_pkg.sv \
	$(RTL)/htd_ram_1r1w.sv \
	$(RTL)/htd_fifo.sv \
	$(RTL)/htd_ext_mem.sv \
	$(RTL)/htd_output.sv
CHECKER_SRCS := \
	$(RTL)/checkers/htd_ext_mem_checker.sv \
	$(RTL)/checkers/htd_output_checker.sv \
	$(RTL)/checkers/htd_ext_mem_bind.sv \
	$(RTL)/checkers/htd_output_bind.sv
TB_SRCS := tb_ext_output.sv

SISO_COUNTS ?= 16 8 4
SEED ?= 1
VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -j 2 --top-module tb_ext_output

include $(ROOT)/dv/random_state.mk

.PHONY: test build lint clean

build: $(foreach count,$(SISO_COUNTS),$(BUILD)/s$(count)/obj/Vtb_ext_output)

$(BUILD)/s%/obj/Vtb_ext_output: $(RTL_SRCS) $(CHECKER_SRCS) $(TB_SRCS) Makefile
	@mkdir -p $(BUILD)/s$*
	verilator $(VERILATOR_FLAGS) -DHTD_NUM_SISO=$* --Mdir $(BUILD)/s$*/obj \
	  $(RTL_SRCS) $(CHECKER_SRCS) $(TB_SRCS) > $(BUILD)/s$*/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/s$*/build.log; exit 1; }

# Runs every SISO count, then totals the results.
test: build
	@pass=0; fail=0; $(STATE_SEED_SH); \
	for count in $(SISO_COUNTS); do \
	  dir=$(BUILD)/s$$count; \
	  state=$$(state_seed "ext_output s$$count $(SEED)"); \
	  echo "[S=$$count] seed=$(SEED) state=$$state"; \
	  $$dir/obj/Vtb_ext_output $(STATE_RESET) +verilator+seed+$$state > $$dir/run.log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL)' $$dir/run.log | sed "s/^/[S=$$count] /"; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir/run.log | tail -n 1); \
	  if [ -n "$$line" ]; then \
	    pass=$$((pass + $$(echo $$line | cut -d' ' -f1))); \
	    fail=$$((fail + $$(echo $$line | cut -d' ' -f3))); \
	  fi; \
	  if [ -z "$$line" ] || [ $$status -ne 0 ]; then \
	    echo "FAIL run for NUM_SISO=$$count, exit status $$status (see $$dir/run.log)"; \
	    fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0 && test $$pass -gt 0

# Package constants that these two units do not use are not reported.
lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM --top-module htd_ext_mem $(RTL_SRCS) $(CHECKER_SRCS)
	verilator --lint-only -Wall -Wno-UNUSEDPARAM --top-module htd_output $(RTL_SRCS) $(CHECKER_SRCS)

clean:
	rm -rf $(BUILD)
