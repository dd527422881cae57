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
# make pnr sets the layout tree with PNR_WORK.
export WORK_HOME = $(HTD_ROOT)/build/syn

# SOURCES
# The tiling modules reference the fake macros, so they are read only in this build.
HTD_FILE_LIST ?= $(HTD_ROOT)/rtl/htd.f
HTD_RTL_FILES := $(addprefix $(HTD_ROOT)/,$(filter-out +% -%,$(shell sed -e 's://.*$$::' $(HTD_FILE_LIST))))
HTD_MACRO_FILES := $(addprefix $(HTD_ROOT)/,$(filter-out +% -%,$(shell sed -e 's://.*$$::' $(HTD_ROOT)/syn/macros.f)))
export VERILOG_FILES = $(HTD_RTL_FILES) $(filter-out $(HTD_RTL_FILES),$(HTD_MACRO_FILES))
export VERILOG_DEFINES = -DHTD_NUM_SISO=$(NUM_SISO) -DHTD_WINDOW_LEN=$(WINDOW_LEN) -DHTD_LLR_WIDTH=$(LLR_WIDTH) -DHTD_ASAP7_MACROS
export SDC_FILE = $(HTD_ROOT)/syn/constraint.sdc

# BLOCK SETTINGS
# The settings of one block are in syn/blocks/, in a file named as the block's layout, which the
# layout's input record lists with this file and the constraints.
HTD_BLOCK_CONFIG := $(HTD_ROOT)/syn/blocks/$(DESIGN_NICKNAME).mk
-include $(HTD_BLOCK_CONFIG)

# SYNTHESIS
# Units past about 40,000 cells are laid out without the instances that their block file names in
# HTD_CUT_MODULES, which are cut after elaboration and laid out on their own. One layout stands for
# all instances with the same parameters (the lanes of the SISO array, and each RAM size of
# htd_ext_mem).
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

# TIMING REPAIR
export PRE_CTS_TCL = $(HTD_ROOT)/syn/repair_timing.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HTD_ROOT)/syn/repair_timing.tcl
