ROOT := ../../..
BUILD ?= $(ROOT)/build/agu_perm
LANE_COUNTS ?= 16 8 4
WINDOW_LEN ?= 32

RTL := $(ROOT)/rtl/htd_pkg.sv \
       $(ROOT)/rtl/htd_ram_1r1w.sv \
       $(ROOT)/rtl/htd_xbar.sv \
       $(ROOT)/rtl/htd_qpp_agu.sv \
       $(ROOT)/rtl/htd_perm_net.sv \
       $(ROOT)/rtl/checkers/htd_qpp_agu_checker.sv \
       $(ROOT)/rtl/checkers/htd_perm_net_checker.sv \
       $(ROOT)/rtl/checkers/htd_qpp_agu_bind.sv \
       $(ROOT)/rtl/checkers/htd_perm_net_bind.sv
TB := htd_agu_perm_tb.sv
MAIN := tb_agu_perm.cpp

VERILATOR ?= verilator

include $(ROOT)/dv/random_state.mk

# Package constants unused by these units would otherwise warn.
VFLAGS := --cc --exe --build -j 2 -Wall -Wno-UNUSEDPARAM --assert --x-assign unique --x-initial unique \
          --top-module htd_agu_perm_tb -o tb

.PHONY: test build lint clean

build: $(foreach lanes,$(LANE_COUNTS),$(BUILD)/s$(lanes)/tb)

test: build
	@passed=0; failed=0; $(STATE_SEED_SH); \
	for lanes in $(LANE_COUNTS); do \
	  log=$(BUILD)/s$$lanes/run.log; \
	  state=$$(state_seed "agu_perm s$$lanes"); \
	  $(BUILD)/s$$lanes/tb $(STATE_RESET) +verilator+seed+$$state > $$log 2>&1; status=$$?; \
	  grep -v ' passed, ' $$log; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  if [ -z "$$summary" ]; then \
	    echo "S=$$lanes: no result, exit status $$status (state=$$state)"; \
	    failed=$$((failed + 1)); continue; \
	  fi; \
	  echo "S=$$lanes: $$summary (state=$$state)"; \
	  passed=$$((passed + $$(echo "$$summary" | cut -d' ' -f1))); \
	  run_failed=$$(echo "$$summary" | cut -d' ' -f3); \
	  if [ $$status -ne 0 ] && [ $$run_failed -eq 0 ]; then run_failed=1; fi; \
	  failed=$$((failed + run_failed)); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(BUILD)/s%/tb: $(RTL) $(TB) $(MAIN) Makefile
	@mkdir -p $(BUILD)/s$*
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/s$* \
	  -DHTD_NUM_SISO=$* -DHTD_WINDOW_LEN=$(WINDOW_LEN) \
	  -CFLAGS "-O1 -DHTD_NUM_SISO=$* -DHTD_WINDOW_LEN=$(WINDOW_LEN)" \
	  $(RTL) $(TB) $(abspath $(MAIN)) > $(BUILD)/s$*/build.log 2>&1 || (cat $(BUILD)/s$*/build.log; exit 1)

lint:
	@for lanes in $(LANE_COUNTS); do \
	  $(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --assert -DHTD_NUM_SISO=$$lanes \
	    --top-module htd_agu_perm_tb $(RTL) $(TB) || exit 1; \
	done

clean:
	rm -rf $(BUILD)
