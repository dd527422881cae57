REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
TB_DIR := $(REPO)/dv/tb
MODEL_DIR := $(REPO)/dv/model

NUM_SISO ?= 16
WINDOW_LEN ?= 32
LLR_WIDTH ?= 6
JOBS ?= 2

ifdef BUILD
BUILD_DIR ?= $(BUILD)
else ifeq ($(NUM_SISO)_$(WINDOW_LEN)_$(LLR_WIDTH),16_32_6)
BUILD_DIR ?= $(REPO)/build/tb
else
BUILD_DIR ?= $(REPO)/build/tb_s$(NUM_SISO)_w$(WINDOW_LEN)_l$(LLR_WIDTH)
endif

ifeq ($(TRACE),1)
TRACE_FLAGS := --trace-fst --trace-structs
BUILD_DIR := $(BUILD_DIR)_trace
endif

BINARY := $(BUILD_DIR)/htd_tb
DEFINES := -DHTD_NUM_SISO=$(NUM_SISO) -DHTD_WINDOW_LEN=$(WINDOW_LEN) -DHTD_LLR_WIDTH=$(LLR_WIDTH)

RTL_ROOT ?= $(REPO)
RTL_FLAGS ?= -f rtl/htd.f
CHECKER_LIST := $(wildcard $(RTL_ROOT)/rtl/htd_checkers.f)
MONITORS := $(wildcard $(TB_DIR)/htd_tb_*_monitor.sv)
BINDS := $(TB_DIR)/htd_tb_binds.sv
TB_CONFIG := $(TB_DIR)/htd_tb.vlt
TB_SOURCES := $(wildcard $(TB_DIR)/*.cpp)
MODEL_SOURCES := $(wildcard $(MODEL_DIR)/*.cpp)
DEPENDENCIES := $(wildcard $(RTL_ROOT)/rtl/*.sv $(RTL_ROOT)/rtl/*.f $(RTL_ROOT)/rtl/checkers/*.sv) \
  $(MONITORS) $(BINDS) $(TB_CONFIG) $(TB_SOURCES) $(wildcard $(TB_DIR)/*.h) $(MODEL_SOURCES) \
  $(MODEL_DIR)/htd_model.h $(wildcard $(MODEL_DIR)/casegen/*.h)

VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style $(TRACE_FLAGS) --top-module htd_turbo_decoder $(DEFINES) \
  -CFLAGS "-std=c++17 -O2 $(TB_CFLAGS) -I$(MODEL_DIR) -I$(TB_DIR) $(DEFINES)" -MAKEFLAGS "OPT_FAST=-O2" \
  $(if $(TB_LDFLAGS),-LDFLAGS "$(TB_LDFLAGS)")

include $(REPO)/dv/random_state.mk

TIMEOUT ?= 900
SEED ?= 1
TEST ?= smoke
STATE_SEED ?= $(call state_seed,$(TEST) $(SEED))
RUNNER := python3 $(TB_DIR)/run_tests.py --binary $(BINARY) --known $(TB_DIR)/known_failures.txt \
  --timeout $(TIMEOUT)

.PHONY: build test test-long test-params test-macros selftest run lint list clean

build: $(BINARY)

$(BINARY): $(DEPENDENCIES)
	mkdir -p $(BUILD_DIR)
	cd $(RTL_ROOT) && verilator $(VERILATOR_FLAGS) $(TB_CONFIG) $(RTL_FLAGS) \
	  $(if $(CHECKER_LIST),-f rtl/htd_checkers.f) $(MONITORS) $(BINDS) --Mdir $(BUILD_DIR)/obj \
	  -o $(BINARY) $(TB_SOURCES) $(MODEL_SOURCES) \
	  > $(BUILD_DIR)/verilator.log 2>&1 || (tail -40 $(BUILD_DIR)/verilator.log; exit 1)
	@grep -c "^%Warning" $(BUILD_DIR)/verilator.log | xargs printf "verilator warnings: %s\n"

test: $(BINARY)
	$(RUNNER) $(TB_DIR)/tests.txt

test-long: $(BINARY)
	$(RUNNER) $(TB_DIR)/tests_long.txt

test-params: $(BINARY)
	$(RUNNER) $(TB_DIR)/tests_params.txt

test-macros: $(BINARY)
	$(RUNNER) $(TB_DIR)/tests_macros.txt

# corrupted expectations must fail
selftest: $(BINARY)
	@for args in "+corrupt_model=0" "+corrupt_model=37" "+corrupt_model=1 +corrupt_hard"; do \
	  if $(BINARY) +test=smoke +seed=1 $(call state_args,smoke 1) $$args > /dev/null; then \
	    echo "selftest: smoke passed with $$args"; exit 1; \
	  else echo "selftest: smoke fails with $$args as it must"; fi; \
	done
	@for args in "+corrupt_busy=-200" "+corrupt_busy=200"; do \
	  if $(BINARY) +test=reg_stats +seed=1 $(call state_args,reg_stats 1) $$args > /dev/null; then \
	    echo "selftest: reg_stats passed with $$args"; exit 1; \
	  else echo "selftest: reg_stats fails with $$args as it must"; fi; \
	done

run: $(BINARY)
	$(BINARY) +test=$(TEST) +seed=$(SEED) $(STATE_RESET) +verilator+seed+$(STATE_SEED) $(ARGS)

list: $(BINARY)
	$(BINARY) +test=

lint:
	cd $(REPO) && for monitor in $(MONITORS); do \
	  verilator --lint-only -Wall -Wno-UNUSEDPARAM $(DEFINES) rtl/htd_pkg.sv $$monitor \
	    --top-module $$(basename $$monitor .sv) || exit 1; \
	done

clean:
	rm -rf $(BUILD_DIR)
