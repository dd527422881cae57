# BUILD PARAMETERS
NUM_SISO ?= 16
WINDOW_LEN ?= 32
LLR_WIDTH ?= 6

# The top or one of its units, laid out on its own. BLOCK_PARAMS sets the parameters of a
# parameterized block as name and value pairs (DEPTH 24 WIDTH 128).
BLOCK ?= htd_turbo_decoder
BLOCK_PARAMS ?=
HTD_SPACE := $() $()

HTD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = $(BLOCK)
export DESIGN_NICKNAME = $(BLOCK)$(if $(strip $(BLOCK_PARAMS)),_$(subst $(HTD_SPACE),_,$(strip $(BLOCK_PARAMS))))
export VERILOG_TOP_PARAMS = $(BLOCK_PARAMS)
export FLOW_VARIANT = s$(NUM_SISO)_w$(WINDOW_LEN)_l$(LLR_WIDTH)
export WORK_HOME = $(HTD_ROOT)/build/syn

# SOURCES
# The tiling modules reference the fake macros, so they are read only in this build.
HTD_FILE_LIST ?= $(HTD_ROOT)/rtl/htd.f
HTD_RTL_FILES := $(addprefix $(HTD_ROOT)/,$(filter-out +% -%,$(shell sed -e 's://.*$$::' $(HTD_FILE_LIST))))
HTD_MACRO_FILES := $(addprefix $(HTD_ROOT)/,$(filter-out +% -%,$(shell sed -e 's://.*$$::' $(HTD_ROOT)/syn/macros.f)))
export VERILOG_FILES = $(HTD_RTL_FILES) $(filter-out $(HTD_RTL_FILES),$(HTD_MACRO_FILES))
export VERILOG_DEFINES = -DHTD_NUM_SISO=$(NUM_SISO) -DHTD_WINDOW_LEN=$(WINDOW_LEN) -DHTD_LLR_WIDTH=$(LLR_WIDTH) -DHTD_ASAP7_MACROS
export SDC_FILE = $(HTD_ROOT)/syn/constraint.sdc

# SYNTHESIS
# Units past about 40,000 cells are laid out without the instances below, which are cut after
# elaboration and laid out on their own. One layout stands for all instances with the same
# parameters (the lanes of the SISO array, and each RAM size of htd_ext_mem).
ifeq ($(BLOCK),htd_siso_array)
HTD_CUT_MODULES = htd_siso
endif
ifeq ($(BLOCK),htd_ext_mem)
HTD_CUT_MODULES = htd_ram_1r1w
endif

# A lane keeps its window buffer and alpha stack, which are register-file macros in this build.
ifneq ($(HTD_CUT_MODULES),)
export HTD_CUT_MODULES
export SYNTH_CANONICALIZE_TCL = $(HTD_ROOT)/syn/cut_blocks.tcl
endif
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096
export ADDER_MAP_FILE =

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
HTD_MACROS := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
    fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
    fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(HTD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HTD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# The fake RAM and register-file macros of the platform come with LEF and Liberty but no GDS, so
# the final merge is allowed to find no layout for them.
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# The shared part of the extrinsic memory has few cells and many pins, and the extrinsic RAM has
# six macros in little logic, so their die is sized for the pins or the macros (3,141 pins need a
# perimeter of 302 um). The controller, with 548 pins on 2,354 cells, is laid out at 20%.
ifeq ($(BLOCK),htd_iter_ctrl)
export CORE_UTILIZATION = 20
endif
ifeq ($(BLOCK),htd_ext_mem)
export CORE_UTILIZATION = 5
endif
# The macro placer split the extrinsic RAM's register files into two rows, and the clock leaves
# that spanned both put 180 ps of clock latency on them at the fast corner, so they are placed
# in one row by hand.
ifeq ($(BLOCK)$(word 2,$(BLOCK_PARAMS)),htd_ram_1r1w768)
export CORE_UTILIZATION = 20
export MACRO_PLACEMENT_TCL = $(HTD_ROOT)/syn/macros_ram_768x60.tcl
endif

# TIMING REPAIR
export PRE_CTS_TCL = $(HTD_ROOT)/syn/repair_timing.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HTD_ROOT)/syn/repair_timing.tcl

# The clock pins of a lane's register files are reached through a longer routed branch than the
# CTS estimate, which took 9 ps of hold slack at the fast corner after routing, so hold repair
# aims at 20 ps.
ifeq ($(BLOCK),htd_siso)
export HOLD_SLACK_MARGIN = 20
endif

# The inputs of the extrinsic RAM go straight to the write ports of six register files, whose 50 ps
# hold time and heavily loaded clock pins need about 100 ps of padding on each input at the fast
# corner. Hold repair took 995 buffers, near the 1,036 that the 50% limit allowed in the block,
# so the limit is the resizer's largest, 100%.
ifeq ($(BLOCK)$(word 2,$(BLOCK_PARAMS)),htd_ram_1r1w768)
export HTD_HOLD_BUFFER_PERCENT = 100
endif
