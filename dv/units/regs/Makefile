ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/regs
RTL := $(ROOT)/rtl
TOP := htd_regs

NUM_SISO ?= 16
WINDOW_LEN ?= 32
LLR_WIDTH ?= 6
DEFINES := -DHTD_NUM_SISO=$(NUM_SISO) -DHTD_WINDOW_LEN=$(WINDOW_LEN) -DHTD_LLR_WIDTH=$(LLR_WIDTH)
OBJ := $(BUILD)/obj_s$(NUM_SISO)_w$(WINDOW_LEN)_l$(LLR_WIDTH)

include $(ROOT)/dv/random_state.mk
STATE_SEED ?= $(call state_seed,regs s$(NUM_SISO)_w$(WINDOW_LEN)_l$(LLR_WIDTH))

OWN_SOURCES := \
	$(RTL)/htd_regs_pkg.sv \
	$(RTL)/htd_job_ring.sv \
	$(RTL)/htd_regs.sv \
	$(RTL)/checkers/htd_regs_checker.sv \
	$(RTL)/checkers/htd_regs_bind.sv \
	$(RTL)/checkers/htd_job_ring_checker.sv \
	$(RTL)/checkers/htd_job_ring_bind.sv
SOURCES := $(RTL)/htd_pkg.sv $(RTL)/htd_fifo.sv $(OWN_SOURCES)

MODEL := $(ROOT)/dv/model
TB := $(CURDIR)/tb_regs.cpp $(CURDIR)/regs_model.cpp $(MODEL)/code.cpp $(MODEL)/channel.cpp
VFLAGS := -Wall --assert $(DEFINES) --top-module $(TOP) -Mdir $(OBJ) --x-assign unique --x-initial unique
CXXFLAGS := -O1 -std=c++17 -I$(ROOT)/include -I$(MODEL) $(DEFINES)

.PHONY: test build lint clean

build: $(OBJ)/V$(TOP)

test: $(OBJ)/V$(TOP)
	$(OBJ)/V$(TOP) $(STATE_RESET) +verilator+seed+$(STATE_SEED)

$(OBJ)/V$(TOP): $(SOURCES) $(TB) regs_model.h $(MODEL)/htd_model.h lint.vlt $(ROOT)/include/htd_regs.h Makefile
	mkdir -p $(OBJ)
	verilator --cc --exe --build -j 2 $(VFLAGS) -CFLAGS "$(CXXFLAGS)" lint.vlt $(SOURCES) $(TB)

lint:
	verilator --lint-only -Wall $(DEFINES) lint.vlt $(SOURCES) --top-module $(TOP)
	verible-verilog-lint --rules=-parameter-name-style $(OWN_SOURCES)
	for file in $(OWN_SOURCES); do verible-verilog-format --verify $$file || exit 1; done

clean:
	rm -rf $(OBJ)
