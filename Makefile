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

.PHONY: all lint elab test test-units test-model test-top test-long formal coverage mutants synth pnr \
  pnr-report pnr-interfaces gate-test gate-reset perf perf-check clean test-params test-macros $(UNIT_TARGETS) \
  $(FORMAL_TARGETS) $(PARAM_RUNS) $(MACRO_RUNS)

all: lint elab test

# LINT
# The further builds that the README claims, beside the default one.
LINT_CONFIGS := 4_16_5 8_64_8 16_16_7 4_64_6 8_32_6 16_64_5 4_32_8 16_32_8

lint:
	verilator --lint-only -Wall $(DEFINES) -f $(RTL_F) --top-module $(TOP)
	verilator --lint-only -Wall --assert $(DEFINES) -f $(RTL_F) -f $(CHECKERS_F) --top-module $(TOP)
	slang --quiet $(DEFINES) -f $(RTL_F) --top $(TOP)
	slang --quiet $(DEFINES) -f $(RTL_F) -f $(CHECKERS_F) --top $(TOP)
	verilator --lint-only -Wall -DHTD_ASAP7_MACROS $(DEFINES) -f $(RTL_F) -f syn/macros.f \
	  -f dv/macros/models.f --top-module $(TOP)
	@set -e; for config in $(LINT_CONFIGS); do \
	  set -- $$(echo $$config | tr _ ' '); \
	  echo "lint NUM_SISO=$$1 WINDOW_LEN=$$2 LLR_WIDTH=$$3"; \
	  verilator --lint-only -Wall --assert -DHTD_NUM_SISO=$$1 -DHTD_WINDOW_LEN=$$2 -DHTD_LLR_WIDTH=$$3 \
	    -f $(RTL_F) -f $(CHECKERS_F) --top-module $(TOP); \
	  slang --quiet -DHTD_NUM_SISO=$$1 -DHTD_WINDOW_LEN=$$2 -DHTD_LLR_WIDTH=$$3 \
	    -f $(RTL_F) -f $(CHECKERS_F) --top $(TOP); \
	done

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab_$(CONFIG)
	yosys -q -l $(BUILD)/elab_$(CONFIG)/yosys.log -p "read_slang $(DEFINES) -f $(RTL_F) --top $(TOP); \
	  hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert"
	@echo "elab: no latch, loop, undriven or multiply driven net in $(CONFIG)"

# TESTS
# Unit testbench runs, one make target each so that they build in parallel.
UNIT_RUNS := \
  siso@CONFIGS=16_32_6 siso@CONFIGS=4_16_6 siso@CONFIGS=8_64_8 siso@CONFIGS=16_32_5 \
  crc@CONFIGS=s16_w16,s16_w32,s16_w64 crc@CONFIGS=s4_w16,s4_w32,s4_w64 \
  agu_perm@LANE_COUNTS=16 agu_perm@LANE_COUNTS=8,4 \
  ext_output@SISO_COUNTS=16,8,4 loader@NUM_SISO=16 loader@NUM_SISO=4 regs@NUM_SISO=16 regs@NUM_SISO=4
UNIT_TARGETS := $(addprefix unit/,$(UNIT_RUNS))
comma := ,

test: test-model test-units test-top

test-model:
	$(MAKE) -C dv/model test BUILD=$(BUILD)/model

test-units: $(UNIT_TARGETS)

$(UNIT_TARGETS):
	$(eval unit_name := $(word 1,$(subst @, ,$(notdir $@))))
	$(eval unit_arg := $(subst $(comma), ,$(word 2,$(subst @, ,$@))))
	$(MAKE) -C dv/units/$(unit_name) test "$(unit_arg)" \
	  BUILD=$(BUILD)/unit_$(subst @,_,$(subst =,_,$(subst $(comma),_,$(notdir $@))))

test-top:
	$(MAKE) -C dv/tb test BUILD=$(BUILD)/tb_$(CONFIG) NUM_SISO=$(NUM_SISO) WINDOW_LEN=$(WINDOW_LEN) LLR_WIDTH=$(LLR_WIDTH)

# Two further builds that cover S = 4 and 8, W = 16 and 64, LLR_WIDTH 5 and 8.
PARAM_RUNS := params/4_16_5 params/8_64_8

test-params: $(PARAM_RUNS)

$(PARAM_RUNS):
	$(eval param_values := $(subst _, ,$(notdir $@)))
	$(MAKE) -C dv/tb test-params NUM_SISO=$(word 1,$(param_values)) \
	  WINDOW_LEN=$(word 2,$(param_values)) LLR_WIDTH=$(word 3,$(param_values)) \
	  BUILD=$(BUILD)/tb_s$(word 1,$(param_values))_w$(word 2,$(param_values))_l$(word 3,$(param_values))

# The macro build's RAM wrappers with the behavioural macro models, which synthesis and layout
# use, at two builds that map the SISO stores to 32-row and 64-row register files.
MACRO_RUNS := macros/4_32_6 macros/8_64_8
MACRO_RTL_FLAGS := -DHTD_ASAP7_MACROS -f rtl/htd.f -f syn/macros.f -f dv/macros/models.f

test-macros: $(MACRO_RUNS)

$(MACRO_RUNS):
	$(eval macro_values := $(subst _, ,$(notdir $@)))
	$(MAKE) -C dv/tb test-macros NUM_SISO=$(word 1,$(macro_values)) \
	  WINDOW_LEN=$(word 2,$(macro_values)) LLR_WIDTH=$(word 3,$(macro_values)) \
	  RTL_FLAGS="$(MACRO_RTL_FLAGS)" \
	  BUILD=$(BUILD)/tb_macros_s$(word 1,$(macro_values))_w$(word 2,$(macro_values))_l$(word 3,$(macro_values))

test-long:
	$(MAKE) -C dv/tb test-long BUILD=$(BUILD)/tb_$(CONFIG) NUM_SISO=$(NUM_SISO) WINDOW_LEN=$(WINDOW_LEN) LLR_WIDTH=$(LLR_WIDTH)

FORMAL_TARGETS := $(addprefix formal/,$(notdir $(patsubst %/,%,$(dir $(wildcard dv/formal/*/Makefile)))))

formal: $(FORMAL_TARGETS)

$(FORMAL_TARGETS):
	$(MAKE) -C dv/$@ formal BUILD=$(BUILD)/$(subst /,_,$@)

coverage:
	$(MAKE) -C dv/coverage coverage BUILD_DIR=$(BUILD)/coverage JOBS=$(JOBS)

# SYNTHESIS AND LAYOUT
synth:
	NUM_SISO=$(NUM_SISO) WINDOW_LEN=$(WINDOW_LEN) LLR_WIDTH=$(LLR_WIDTH) NUM_CORES=4 syn/run_synth.sh

# Layout of the S=4 build. The top is far past the 40,000 cells that one layout takes, so make pnr
# lays out every block of PNR_BLOCKS, as many at a time as PNR_MEMORY_GIB allows, checks the block
# reports (pnr-report), times the assembled top (pnr-interfaces) and runs both gate-level checks on
# a fresh synthesis of the S=4 top. It fails when any of them fails. make pnr BLOCK=<unit> lays out
# one block, and BLOCK_PARAMS gives the parameters of a block laid out with other than its
# defaults (NUM_PORTS 2, DEPTH 24 WIDTH 128). PNR_STEP=synth stops after synthesis, and
# PNR_NUM_SISO=16 with it gives the cells of a unit of the default build. PNR_WORK is the layout
# tree, which may lie outside the work tree. Before the flow starts, syn/inputs.py records a hash
# of every source file that the block's hierarchy uses and of the settings the flow reads, and
# pnr-report and pnr-interfaces fail when a block has no record or a file it read differs from
# this tree or between the records.
BLOCK ?=
PNR_STEP ?= finish
PNR_NUM_SISO ?= 4
PNR_CORES ?= 4
PNR_MEMORY_GIB ?= 20
PNR_WORK ?= $(CURDIR)/build/syn
BLOCK_PARAMS ?=
PNR_CONFIG := s$(PNR_NUM_SISO)_w$(WINDOW_LEN)_l$(LLR_WIDTH)
space := $() $()
PNR_NAME := $(BLOCK)$(if $(strip $(BLOCK_PARAMS)),_$(subst $(space),_,$(strip $(BLOCK_PARAMS))))
# Longest layouts first, so that the small ones fill the memory beside them.
PNR_BLOCKS ?= htd_llr_loader htd_siso htd_siso_array htd_ram_1r1w_DEPTH_24_WIDTH_128 htd_regs \
  htd_crc htd_perm_net htd_ext_mem htd_output htd_ram_1r1w_DEPTH_768_WIDTH_60 htd_qpp_agu \
  htd_iter_ctrl htd_reset_sync_NUM_PORTS_2
PNR_DEFINES := -DHTD_NUM_SISO=$(PNR_NUM_SISO) -DHTD_WINDOW_LEN=$(WINDOW_LEN) -DHTD_LLR_WIDTH=$(LLR_WIDTH) \
  -DHTD_ASAP7_MACROS
PNR_FLOW := TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  NUM_CORES=$(PNR_CORES) NUM_SISO=$(PNR_NUM_SISO) WINDOW_LEN=$(WINDOW_LEN) LLR_WIDTH=$(LLR_WIDTH) \
  BLOCK=$(BLOCK) BLOCK_PARAMS="$(BLOCK_PARAMS)" WORK_HOME=$(PNR_WORK)

ifeq ($(strip $(BLOCK)),)
pnr:
	python3 syn/pnr_blocks.py --work $(PNR_WORK) --memory $(PNR_MEMORY_GIB) \
	  --make-arg PNR_STEP=$(PNR_STEP) --make-arg PNR_NUM_SISO=$(PNR_NUM_SISO) \
	  --make-arg PNR_CORES=$(PNR_CORES) --make-arg PNR_WORK=$(PNR_WORK) $(PNR_BLOCKS)
ifeq ($(PNR_STEP),finish)
	$(MAKE) --no-print-directory pnr-report
	$(MAKE) --no-print-directory pnr-interfaces
	$(MAKE) --no-print-directory synth NUM_SISO=$(PNR_NUM_SISO)
	$(MAKE) --no-print-directory gate-reset NUM_SISO=$(PNR_NUM_SISO)
	$(MAKE) --no-print-directory gate-test NUM_SISO=$(PNR_NUM_SISO)
endif
else
pnr:
ifeq ($(PNR_STEP),finish)
	python3 syn/inputs.py record --root $(CURDIR) --work $(PNR_WORK) --config $(PNR_CONFIG) \
	  --name $(PNR_NAME) --top $(BLOCK) --params "$(BLOCK_PARAMS)" \
	  $(addprefix --define=,$(PNR_DEFINES)) --file-list rtl/htd.f --file-list syn/macros.f
endif
	$(PNR_FLOW) $(PNR_STEP)
ifeq ($(PNR_STEP),finish)
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=htd_pnr_signoff
	python3 syn/report.py blocks $(PNR_WORK) $(PNR_CONFIG) $(PNR_NAME)
endif
endif

pnr-report:
	python3 syn/inputs.py check --root $(CURDIR) $(PNR_WORK) $(PNR_CONFIG) $(PNR_BLOCKS)
	python3 syn/report.py blocks $(PNR_WORK) $(PNR_CONFIG) $(PNR_BLOCKS)

# Timing of the S=4 top from the final layouts of its blocks. Yosys writes the top as a structural
# netlist with every laid-out block as an instance, and OpenSTA links it to the final netlist and
# parasitics of each block and times it at both corners, with the clock propagated through the
# tree of each block and ideal wires between blocks. It reads PNR_WORK and never writes it.
# INTERFACE_SDC constrains the ports of the top.
INTERFACE_WORK := $(BUILD)/pnr_interfaces
INTERFACE_SDC ?= $(CURDIR)/syn/constraint.sdc
INTERFACE_NETLIST := $(INTERFACE_WORK)/htd_turbo_decoder.v
# An empty value stops make with an error, because $(shell) drops the exit status of the flow.
flow_variable = $(or $(shell $(MAKE) -s --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk print-$(1) | sed -n 's/^$(1): //p'), \
  $(error $(2) is empty because the flow printed no $(1) from syn/config.mk))

pnr-interfaces:
	python3 syn/inputs.py check --root $(CURDIR) $(PNR_WORK) $(PNR_CONFIG) $(PNR_BLOCKS)
	rm -rf $(INTERFACE_WORK)
	mkdir -p $(INTERFACE_WORK)
	HTD_MACRO_LIBS="$(call flow_variable,ADDITIONAL_LIBS,HTD_MACRO_LIBS)" \
	  HTD_TOP_NETLIST=$(INTERFACE_NETLIST) \
	  HTD_DEFINES="$(PNR_DEFINES)" \
	  yosys -q -l $(INTERFACE_WORK)/yosys.log -c syn/top_netlist.tcl
	WC_LIB_FILES="$(call flow_variable,WC_LIB_FILES,WC_LIB_FILES)" \
	  BC_LIB_FILES="$(call flow_variable,BC_LIB_FILES,BC_LIB_FILES)" \
	  PNR_WORK=$(PNR_WORK) PNR_CONFIG=$(PNR_CONFIG) PNR_BLOCKS="$(PNR_BLOCKS)" \
	  HTD_TOP_NETLIST=$(INTERFACE_NETLIST) HTD_SDC=$(INTERFACE_SDC) INTERFACE_WORK=$(INTERFACE_WORK) \
	  sta -no_init -exit syn/top_sta.tcl > $(INTERFACE_WORK)/sta.log || \
	  { tail -n 20 $(INTERFACE_WORK)/sta.log; false; }
	python3 syn/report.py assembled $(INTERFACE_WORK)/htd_pnr_interfaces.rpt

# GATE-LEVEL SIMULATION
# Outside CI, on the netlist that make synth wrote for the same build.
GATE_NETLIST ?= $(CURDIR)/build/syn/results/asap7/$(TOP)/$(CONFIG)/1_2_yosys.v

gate-test:
	$(MAKE) -C dv/gate test BUILD=$(BUILD)/gate_$(CONFIG) NETLIST=$(GATE_NETLIST) JOBS=2 \
	  NUM_SISO=$(NUM_SISO) WINDOW_LEN=$(WINDOW_LEN) LLR_WIDTH=$(LLR_WIDTH)

gate-reset:
	$(MAKE) -C dv/gate reset BUILD=$(BUILD)/gate_$(CONFIG) NETLIST=$(GATE_NETLIST) \
	  NUM_SISO=$(NUM_SISO) WINDOW_LEN=$(WINDOW_LEN) LLR_WIDTH=$(LLR_WIDTH)

MUTANT_JOBS ?= 6

mutants:
	python3 dv/mutants/mutants.py run --jobs $(MUTANT_JOBS)

perf:
	$(MAKE) -C dv/model perf BUILD=$(BUILD)/model

# The coding loss requirement at K=1024 and K=6144, outside CI, about 8 minutes on 2 threads
perf-check:
	$(MAKE) -C dv/model perf-check BUILD=$(BUILD)/model

clean:
	rm -rf $(BUILD)
