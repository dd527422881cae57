SHELL := /bin/bash
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
GATE_DIR := $(REPO)/dv/gate
TB_DIR := $(REPO)/dv/tb
MODEL_DIR := $(REPO)/dv/model

NUM_SISO ?= 4
WINDOW_LEN ?= 32
LLR_WIDTH ?= 6
JOBS ?= 2
CONFIG := s$(NUM_SISO)_w$(WINDOW_LEN)_l$(LLR_WIDTH)
BUILD ?= $(REPO)/build/gate_$(CONFIG)
NETLIST ?= $(REPO)/build/syn/results/asap7/htd_turbo_decoder/$(CONFIG)/1_2_yosys.v
DEFINES := -DHTD_NUM_SISO=$(NUM_SISO) -DHTD_WINDOW_LEN=$(WINDOW_LEN) -DHTD_LLR_WIDTH=$(LLR_WIDTH)

# CELL MODELS
# Icarus reads the library's own models. Verilator cannot read their register tables, so it
# takes the combinational files and the two-state registers in this folder.
CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELLS := $(sort $(wildcard $(CELL_DIR)/*RVT*.v)) $(CELL_DIR)/empty.v
COMB_CELLS := $(filter-out %_SEQ_RVT_TT_220101.v,$(CELLS))
MACROS := $(addprefix $(REPO)/,$(shell cat $(REPO)/dv/macros/models.f))

# DECODE TEST ON THE NETLIST
BINARY := $(BUILD)/htd_gate_tb
TB_SOURCES := $(wildcard $(TB_DIR)/*.cpp)
MODEL_SOURCES := $(wildcard $(MODEL_DIR)/*.cpp)
TEST ?= smoke
SEED ?= 1

include $(REPO)/dv/random_state.mk
STATE_SEED ?= $(call state_seed,$(TEST) $(SEED))

VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD --top-module htd_turbo_decoder \
  -CFLAGS "-std=c++17 -O1 -I$(MODEL_DIR) -I$(TB_DIR) $(DEFINES) -DHTD_TB_NETLIST" \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

.PHONY: test reset check-netlist clean

check-netlist:
	@test -f $(NETLIST) || { echo "no netlist at $(NETLIST), run make synth NUM_SISO=$(NUM_SISO)"; exit 1; }
	@test -d $(CELL_DIR) || { echo "no cell models at $(CELL_DIR)"; exit 1; }

$(BINARY): $(NETLIST) $(GATE_DIR)/asap7_seq_2state.v $(TB_SOURCES) $(wildcard $(TB_DIR)/*.h) \
    $(MODEL_SOURCES) $(MODEL_DIR)/htd_model.h | check-netlist
	mkdir -p $(BUILD)
	verilator $(VERILATOR_FLAGS) $(NETLIST) $(COMB_CELLS) $(GATE_DIR)/asap7_seq_2state.v $(MACROS) \
	  --Mdir $(BUILD)/obj -o $(BINARY) $(TB_SOURCES) $(MODEL_SOURCES) \
	  > $(BUILD)/verilator.log 2>&1 || (tail -40 $(BUILD)/verilator.log; exit 1)

test: check-netlist $(BINARY)
	$(BINARY) +test=$(TEST) +seed=$(SEED) $(STATE_RESET) +verilator+seed+$(STATE_SEED) | tee $(BUILD)/$(TEST)_$(SEED).log; exit $${PIPESTATUS[0]}

# RESET FROM X
$(BUILD)/reset.vvp: $(NETLIST) $(GATE_DIR)/htd_gate_reset_tb.sv | check-netlist
	mkdir -p $(BUILD)
	iverilog -g2012 $(DEFINES) -s htd_gate_reset_tb -o $@ $(REPO)/rtl/htd_pkg.sv \
	  $(GATE_DIR)/htd_gate_reset_tb.sv $(NETLIST) $(CELLS) $(MACROS) \
	  > $(BUILD)/iverilog.log 2>&1 || (grep -v '^.*sorry: ifnone' $(BUILD)/iverilog.log | tail -40; exit 1)

reset: check-netlist $(BUILD)/reset.vvp
	vvp -n $(BUILD)/reset.vvp | tee $(BUILD)/reset.log; exit $${PIPESTATUS[0]}
	grep -q '^PASS gate_reset' $(BUILD)/reset.log

clean:
	rm -rf $(BUILD)
