BUILD ?= ../../../build/crc
ROOT := ../../..
CONFIGS ?= s16_w16 s16_w32 s16_w64 s4_w16 s4_w32 s4_w64
RANDOM_JOBS ?= 40
VFLAGS ?=

include $(ROOT)/dv/random_state.mk

RTL := \
  $(ROOT)/rtl/htd_pkg.sv \
  $(ROOT)/rtl/htd_crc_mul_x.sv \
  $(ROOT)/rtl/htd_crc_gf_mul.sv \
  $(ROOT)/rtl/htd_crc_setup.sv \
  $(ROOT)/rtl/htd_crc_lane.sv \
  $(ROOT)/rtl/htd_crc_second_pass.sv \
  $(ROOT)/rtl/htd_crc.sv
CHECKERS := \
  $(ROOT)/rtl/checkers/htd_crc_checker.sv \
  $(ROOT)/rtl/checkers/htd_crc_bind.sv
TB := htd_crc_tb.sv htd_crc_tb.cpp

lanes_of = $(patsubst s%,%,$(word 1,$(subst _, ,$(1))))
window_of = $(patsubst w%,%,$(word 2,$(subst _, ,$(1))))

BINS := $(foreach c,$(CONFIGS),$(BUILD)/$(c)/Vhtd_crc_tb)

.PHONY: test build lint clean

test: $(BINS)
	@pass=0; fail=0; $(STATE_SEED_SH); \
	for c in $(CONFIGS); do \
	  log=$(BUILD)/$$c/run.log; \
	  state=$$(state_seed "crc $$c"); \
	  $(BUILD)/$$c/Vhtd_crc_tb +jobs=$(RANDOM_JOBS) $(STATE_RESET) +verilator+seed+$$state > $$log 2>&1; rc=$$?; \
	  line=$$(tail -n 1 $$log); \
	  p=$$(echo "$$line" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\1/p'); \
	  f=$$(echo "$$line" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\2/p'); \
	  if [ -z "$$p" ] || [ $$rc -ne 0 ]; then grep -m 20 -E 'FAIL|Error|Assertion' $$log; fi; \
	  if [ -z "$$p" ]; then p=0; f=1; elif [ $$rc -ne 0 ] && [ "$$f" = "0" ]; then f=1; fi; \
	  echo "$$c: $$p passed, $$f failed (state=$$state)"; \
	  pass=$$((pass + p)); fail=$$((fail + f)); \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

build: $(BINS)

$(BUILD)/%/Vhtd_crc_tb: $(RTL) $(CHECKERS) $(TB) lint.vlt
	mkdir -p $(BUILD)/$*
	verilator --cc --exe --build -j 2 -Wall --assert $(VFLAGS) \
	  -DHTD_NUM_SISO=$(call lanes_of,$*) -DHTD_WINDOW_LEN=$(call window_of,$*) \
	  -CFLAGS "-O1 -DTB_NUM_SISO=$(call lanes_of,$*) -DTB_WINDOW_LEN=$(call window_of,$*)" \
	  --top-module htd_crc_tb --Mdir $(BUILD)/$* -o Vhtd_crc_tb \
	  lint.vlt $(RTL) $(CHECKERS) $(TB)

lint:
	@for c in $(CONFIGS); do \
	  verilator --lint-only -Wall -DHTD_NUM_SISO=$$(echo $$c | sed 's/s\([0-9]*\)_.*/\1/') \
	    -DHTD_WINDOW_LEN=$$(echo $$c | sed 's/.*_w\([0-9]*\)/\1/') \
	    --top-module htd_crc lint.vlt $(RTL) $(CHECKERS) || exit 1; \
	done
	verible-verilog-lint --rules=-parameter-name-style $(filter-out %htd_pkg.sv,$(RTL)) $(CHECKERS) htd_crc_tb.sv

clean:
	rm -rf $(BUILD)
