ROOT := $(abspath ../../..)
RTL := $(ROOT)/rtl
BUILD := $(ROOT)/build/ext_output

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

.PHONY: test lint clean

# Builds and runs every SISO count, then totals the results.
test:
	@pass=0; fail=0; \
	for count in $(SISO_COUNTS); do \
	  dir=$(BUILD)/s$$count; \
	  mkdir -p $$dir; \
	  if ! verilator $(VERILATOR_FLAGS) -DHTD_NUM_SISO=$$count --Mdir $$dir/obj \
	      $(RTL_SRCS) $(CHECKER_SRCS) $(TB_SRCS) > $$dir/build.log 2>&1; then \
	    echo "FAIL build for NUM_SISO=$$count (see $$dir/build.log)"; fail=$$((fail + 1)); continue; \
	  fi; \
	  $$dir/obj/Vtb_ext_output +verilator+seed+$(SEED) > $$dir/run.log 2>&1; \
	  grep -E '^(PASS|FAIL)' $$dir/run.log | sed "s/^/[S=$$count] /"; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir/run.log | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL run for NUM_SISO=$$count ended early (see $$dir/run.log)"; fail=$$((fail + 1)); \
	  else \
	    pass=$$((pass + $$(echo $$line | cut -d' ' -f1))); \
	    fail=$$((fail + $$(echo $$line | cut -d' ' -f3))); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

# Package constants that these two units do not use are not reported.
lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM --top-module htd_ext_mem $(RTL_SRCS) $(CHECKER_SRCS)
	verilator --lint-only -Wall -Wno-UNUSEDPARAM --top-module htd_output $(RTL_SRCS) $(CHECKER_SRCS)

clean:
	rm -rf $(BUILD)
