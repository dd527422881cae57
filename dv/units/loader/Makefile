# Unit test of htd_llr_loader
ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/loader
NUM_SISO ?= 16
WINDOW_LEN ?= 32
LLR_WIDTH ?= 6
SEED ?= 1
JOBS ?= 2

include $(ROOT)/dv/random_state.mk
STATE_SEED ?= $(call state_seed,loader s$(NUM_SISO)_w$(WINDOW_LEN)_l$(LLR_WIDTH) $(SEED))

DEFINES := -DHTD_NUM_SISO=$(NUM_SISO) -DHTD_WINDOW_LEN=$(WINDOW_LEN) -DHTD_LLR_WIDTH=$(LLR_WIDTH)
OBJ := $(BUILD)/s$(NUM_SISO)_l$(LLR_WIDTH)

RTL := \
  $(ROOT)/rtl/htd_pkg.sv \
  $(ROOT)/rtl/htd_fifo.sv \
  $(ROOT)/rtl/htd_reset_sync.sv \
  $(ROOT)/rtl/htd_ram_1rw.sv \
  $(ROOT)/rtl/htd_llr_walker.sv \
  $(ROOT)/rtl/htd_llr_place.sv \
  $(ROOT)/rtl/htd_llr_rows.sv \
  $(ROOT)/rtl/htd_chan_buf.sv \
  $(ROOT)/rtl/htd_llr_loader.sv \
  $(ROOT)/rtl/checkers/htd_llr_loader_checker.sv \
  $(ROOT)/rtl/checkers/htd_llr_loader_bind.sv

TB := $(CURDIR)/htd_llr_loader_tb.sv
CPP := $(CURDIR)/tb_main.cpp
BIN := $(OBJ)/Vhtd_llr_loader_tb

.PHONY: test build lint clean

test: $(BIN)
	$(BIN) +seed=$(SEED) $(STATE_RESET) +verilator+seed+$(STATE_SEED)

build: $(BIN)

$(BIN): $(RTL) $(TB) $(CPP) $(CURDIR)/lint.vlt
	mkdir -p $(OBJ)
	verilator --cc --exe --build -j $(JOBS) -Wall --assert $(DEFINES) \
	  -CFLAGS "-O1 -std=c++17" --Mdir $(OBJ) --top-module htd_llr_loader_tb \
	  $(CURDIR)/lint.vlt $(RTL) $(TB) $(CPP)

lint:
	verilator --lint-only -Wall --assert $(DEFINES) --top-module htd_llr_loader_tb \
	  $(CURDIR)/lint.vlt $(RTL) $(TB)

clean:
	rm -rf $(OBJ)
