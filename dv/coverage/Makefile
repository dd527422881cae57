REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
COV_DIR := $(REPO)/dv/coverage
TB_DIR := $(REPO)/dv/tb
MODEL_DIR := $(REPO)/dv/model

NUM_SISO ?= 16
WINDOW_LEN ?= 32
LLR_WIDTH ?= 6
JOBS ?= 4
TIMEOUT ?= 300
TESTS ?= $(TB_DIR)/tests.txt
RTL_LIST ?= $(REPO)/rtl/htd.f

BUILD_DIR ?= $(REPO)/build/coverage
BINARY := $(BUILD_DIR)/htd_tb_cov
RUN_DIR := $(BUILD_DIR)/runs
REPORT_DIR := $(BUILD_DIR)/report
DEFINES := -DHTD_NUM_SISO=$(NUM_SISO) -DHTD_WINDOW_LEN=$(WINDOW_LEN) -DHTD_LLR_WIDTH=$(LLR_WIDTH)

# SOURCES
MONITORS := $(wildcard $(TB_DIR)/htd_tb_*_monitor.sv)
BINDS := $(TB_DIR)/htd_tb_binds.sv
COVER_SV := $(COV_DIR)/htd_cover_points.sv $(COV_DIR)/htd_cover_binds.sv
TB_SOURCES := $(wildcard $(TB_DIR)/*.cpp)
MODEL_SOURCES := $(wildcard $(MODEL_DIR)/*.cpp)
COVER_CPP := $(COV_DIR)/htd_cover_write.cpp
CONFIG := $(COV_DIR)/htd_coverage.vlt
TB_CONFIG := $(TB_DIR)/htd_tb.vlt

# Files of the build without line or branch points. The packages hold no process, the NII store
# is a single RAM instance and the top holds only instances and assignments.
NO_POINTS := rtl/htd_pkg.sv rtl/htd_regs_pkg.sv rtl/htd_siso_pkg.sv rtl/htd_nii_store.sv \
  rtl/htd_turbo_decoder.sv

DEPENDENCIES := $(wildcard $(REPO)/rtl/*.sv $(REPO)/rtl/*.f $(REPO)/rtl/checkers/*.sv) $(RTL_LIST) \
  $(MONITORS) $(BINDS) $(COVER_SV) $(TB_SOURCES) $(wildcard $(TB_DIR)/*.h) $(MODEL_SOURCES) \
  $(MODEL_DIR)/htd_model.h $(wildcard $(MODEL_DIR)/casegen/*.h) $(COVER_CPP) $(CONFIG) $(TB_CONFIG)

# Flags of the top-level testbench plus line and user coverage. Line coverage brings the branch points.
VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --coverage-line --coverage-user \
  --top-module htd_turbo_decoder $(DEFINES) \
  -CFLAGS "-std=c++17 -O2 -I$(MODEL_DIR) -I$(TB_DIR) $(DEFINES)" -MAKEFLAGS "OPT_FAST=-O2"

SCRIPT := python3 $(COV_DIR)/htd_coverage.py

.PHONY: coverage build run report lint clean

# The report runs after failing tests too, so that the figures are always shown.
coverage: $(BINARY)
	@status=0; \
	$(MAKE) -f $(COV_DIR)/Makefile run || status=1; \
	$(MAKE) -f $(COV_DIR)/Makefile report || status=1; \
	exit $$status

build: $(BINARY)

$(BINARY): $(DEPENDENCIES)
	mkdir -p $(BUILD_DIR)
	cd $(REPO) && verilator $(VERILATOR_FLAGS) $(CONFIG) $(TB_CONFIG) -f $(RTL_LIST) \
	  -f rtl/htd_checkers.f $(MONITORS) $(BINDS) $(COVER_SV) --Mdir $(BUILD_DIR)/obj -o $(BINARY) \
	  $(TB_SOURCES) $(MODEL_SOURCES) $(COVER_CPP) \
	  > $(BUILD_DIR)/verilator.log 2>&1 || (tail -40 $(BUILD_DIR)/verilator.log; exit 1)

run: $(BINARY)
	$(SCRIPT) run --binary $(BINARY) --list $(TESTS) --known $(TB_DIR)/known_failures.txt \
	  --runs $(RUN_DIR) --jobs $(JOBS) --timeout $(TIMEOUT)

report:
	cd $(REPO) && $(SCRIPT) report --runs $(RUN_DIR) --list $(TESTS) --report $(REPORT_DIR) \
	  --known $(TB_DIR)/known_failures.txt --config $(CONFIG) --rtl-list $(RTL_LIST) \
	  --no-points $(NO_POINTS)

lint:
	cd $(REPO) && verilator --lint-only -Wall -Wno-UNUSEDPARAM $(DEFINES) rtl/htd_pkg.sv \
	  $(COV_DIR)/htd_cover_points.sv --top-module htd_cover_points

clean:
	rm -rf $(BUILD_DIR)
