# Build configuration
NUM_SISO ?= 16
WINDOW_LEN ?= 32
LLR_WIDTH ?= 6
CONFIG := s$(NUM_SISO)_w$(WINDOW_LEN)_l$(LLR_WIDTH)
DEFINES := -DHTD_NUM_SISO=$(NUM_SISO) -DHTD_WINDOW_LEN=$(WINDOW_LEN) -DHTD_LLR_WIDTH=$(LLR_WIDTH)
BUILD ?= $(CURDIR)/build
TOP := htd_turbo_decoder
RTL_F := rtl/htd.f
CHECKERS_F := rtl/htd_checkers.f
JOBS ?= 4

UNIT_TESTS := $(sort $(dir $(wildcard dv/units/*/Makefile)))

export TMPDIR ?= /tmp

.PHONY: all lint elab test test-units test-model test-top test-long formal synth pnr perf clean

all: lint elab test

# LINT
lint:
	verilator --lint-only -Wall $(DEFINES) -f $(RTL_F) --top-module $(TOP)
	verilator --lint-only -Wall --assert $(DEFINES) -f $(RTL_F) -f $(CHECKERS_F) --top-module $(TOP)
	slang --quiet $(DEFINES) -f $(RTL_F) --top $(TOP)
	slang --quiet $(DEFINES) -f $(RTL_F) -f $(CHECKERS_F) --top $(TOP)

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab_$(CONFIG)
	yosys -q -l $(BUILD)/elab_$(CONFIG)/yosys.log -p "read_slang $(DEFINES) -f $(RTL_F) --top $(TOP); \
	  hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert"
	@echo "elab: no latch, loop, undriven or multiply driven net in $(CONFIG)"

# TESTS
test: test-model test-units test-top

test-model:
	$(MAKE) -C dv/model test BUILD=$(BUILD)/model

test-units:
	@set -e; for unit in $(UNIT_TESTS); do \
	  $(MAKE) -C $$unit test BUILD=$(BUILD)/unit_$$(basename $$unit); \
	done

test-top:
	$(MAKE) -C dv/tb test BUILD=$(BUILD)/tb_$(CONFIG) NUM_SISO=$(NUM_SISO) WINDOW_LEN=$(WINDOW_LEN) LLR_WIDTH=$(LLR_WIDTH)

test-long:
	$(MAKE) -C dv/tb test-long BUILD=$(BUILD)/tb_$(CONFIG) NUM_SISO=$(NUM_SISO) WINDOW_LEN=$(WINDOW_LEN) LLR_WIDTH=$(LLR_WIDTH)

formal:
	@set -e; for dir in $(sort $(dir $(wildcard dv/formal/*/Makefile))); do \
	  $(MAKE) -C $$dir formal BUILD=$(BUILD)/formal_$$(basename $$dir); \
	done

perf:
	$(MAKE) -C dv/model perf BUILD=$(BUILD)/model

clean:
	rm -rf $(BUILD)
