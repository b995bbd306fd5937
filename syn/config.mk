# Vihren-CAL flow configuration

VHC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# Select build and size
VHC_BUILD ?= se
VHC_NUM_CONV ?= 512
VHC_FILE_LIST ?= $(VHC_ROOT)/rtl/vhc_$(VHC_BUILD).f

# Select a unit for layout unit by unit; empty selects the whole build
VHC_UNIT ?=
VHC_NUM_SETS = $(if $(filter de,$(VHC_BUILD)),2,1)
VHC_SET_UNITS = ingest correct table_mgr capture tracker ctrl

export PLATFORM = asap7
ifeq ($(VHC_BUILD),pc)
# The projection compressor has its own top and no converter count
export DESIGN_NAME = vhc_pc_top
else ifeq ($(strip $(VHC_UNIT)),)
export DESIGN_NAME = vhc_$(VHC_BUILD)
export VERILOG_TOP_PARAMS = NUM_CONV $(VHC_NUM_CONV)
else
export DESIGN_NAME = vhc_$(VHC_UNIT)
ifneq ($(filter $(VHC_UNIT),$(VHC_SET_UNITS)),)
export VERILOG_TOP_PARAMS = NUM_SETS $(VHC_NUM_SETS) NUM_CONV $(VHC_NUM_CONV)
endif
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Read sources from the file list, which names them relative to the repository root
export VERILOG_FILES = $(addprefix $(VHC_ROOT)/,$(filter %.sv %.v,$(shell sed -e 's://.*$$::' $(VHC_FILE_LIST))))
export VERILOG_DEFINES = -D VHC_SYNTH_MACROS
export SDC_FILE = $(VHC_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
# Without -noabc the coarse pass maps adders to ripple chains
export SYNTH_ARGS = -noabc
# Leave adders to the parallel-prefix map instead of full-adder cells
export ADDER_MAP_FILE :=

# Declare every macro that the RAM wrappers can instantiate
VHC_MACROS = fakeram7_256x32 fakeram7_2048x39 fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(VHC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(VHC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Time at the slow corner and keep the fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Use at most four threads
export NUM_CORES ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))

# Floorplan and placement for layout at reduced size
export CORE_UTILIZATION ?= 35
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT ?= 100

# Allow hold repair the buffers that zero minimum port delays need
export VHC_MAX_BUFFER_PERCENT ?= 100
export PRE_CTS_TCL = $(VHC_ROOT)/syn/repair_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(VHC_ROOT)/syn/repair_hold.tcl
