# Vihren-CAL flow configuration

VHC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# Select build and size
VHC_BUILD ?= se
VHC_NUM_CONV ?= 512
VHC_FILE_LIST ?= $(VHC_ROOT)/rtl/vhc_$(VHC_BUILD).f

# Name the units of the top level
VHC_UNITS = ingest correct badchan egress table_mgr capture tracker ctrl
VHC_SET_UNITS = ingest correct table_mgr capture tracker ctrl
VHC_NUM_SETS = $(if $(filter de,$(VHC_BUILD)),2,1)
# Harden the matrix's row module once and place it four times, because the whole matrix is
# too large for one block. The matrix's coefficient selection, operand and valid registers
# and pass-through pipeline join the top level.
VHC_PCD_UNITS = ingest pileup repair stencil matrix_row egress table ctrl

# Select the design: block.mk sets a unit, otherwise the build's top level. With
# VHC_HARDEN 1 the top level takes every unit as a hardened block.
VHC_UNIT ?=
VHC_HARDEN ?= 0

export PLATFORM = asap7
ifeq ($(VHC_BUILD),pc)
# The projection compressor has its own top and no converter count
export DESIGN_NAME = vhc_pc_top
else ifeq ($(VHC_BUILD),pcd)
# The photon-counting engine has its own top and units, sized by its row and pixel limits
VHC_MAX_ROW_LEN ?= 512
VHC_MAX_PIXELS ?= 16384
ifeq ($(strip $(VHC_UNIT)),)
export DESIGN_NAME = vhc_pcd_top
export VERILOG_TOP_PARAMS = MAX_ROW_LEN $(VHC_MAX_ROW_LEN) MAX_PIXELS $(VHC_MAX_PIXELS)
ifeq ($(VHC_HARDEN),1)
export BLOCKS = $(addprefix vhc_pcd_,$(VHC_PCD_UNITS))
endif
else
# Give each unit the sizes that the top level passes it
VHC_SIZES_pcd_ingest = MAX_ROW_LEN $(VHC_MAX_ROW_LEN) MAX_PIXELS $(VHC_MAX_PIXELS)
VHC_SIZES_pcd_stencil = MAX_ROW_LEN $(VHC_MAX_ROW_LEN)
VHC_SIZES_pcd_table = MAX_PIXELS $(VHC_MAX_PIXELS)
VHC_SIZES_pcd_ctrl = MAX_ROW_LEN $(VHC_MAX_ROW_LEN) MAX_PIXELS $(VHC_MAX_PIXELS)
export DESIGN_NAME = vhc_$(VHC_UNIT)
ifneq ($(VHC_SIZES_$(VHC_UNIT)),)
export VERILOG_TOP_PARAMS = $(VHC_SIZES_$(VHC_UNIT))
endif
endif
else ifeq ($(strip $(VHC_UNIT)),)
export DESIGN_NAME = vhc_$(VHC_BUILD)
export VERILOG_TOP_PARAMS = NUM_CONV $(VHC_NUM_CONV)
ifeq ($(VHC_HARDEN),1)
export BLOCKS = $(addprefix vhc_,$(VHC_UNITS))
endif
else
export DESIGN_NAME = vhc_$(VHC_UNIT)
ifneq ($(filter $(VHC_UNIT),$(VHC_SET_UNITS)),)
export VERILOG_TOP_PARAMS = NUM_SETS $(VHC_NUM_SETS) NUM_CONV $(VHC_NUM_CONV)
endif
endif
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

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
VHC_MACRO_LIBS = $(foreach macro,$(VHC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS = $(foreach macro,$(VHC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export GDS_ALLOW_EMPTY = fake.*

# Name the hardened blocks' timing models per corner. The flow's block list expects one
# typical model, which generate_abstract does not write when corners are set, so the
# list of additional models is fixed here and not extended by the flow.
VHC_BLOCK_STEMS = $(foreach block,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(block)/$(FLOW_VARIANT)/$(block))
override ADDITIONAL_LIBS = $(VHC_MACRO_LIBS) $(addsuffix _WC.lib,$(VHC_BLOCK_STEMS))
export ADDITIONAL_LIBS

# Time at the slow corner and keep the fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(VHC_MACRO_LIBS) $(addsuffix _WC.lib,$(VHC_BLOCK_STEMS))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(VHC_MACRO_LIBS) $(addsuffix _BC.lib,$(VHC_BLOCK_STEMS))

# Use at most four threads
export NUM_CORES ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))

# Floorplan and placement; block.mk sets the utilization per unit. The top level keeps
# wide halos, because every wire between units runs in the channels between the blocks.
ifneq ($(BLOCKS),)
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION ?= 50
else
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION ?= 35
endif
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT ?= 100

# Move the clock pin next to its sinks once placement is done
export POST_DETAIL_PLACE_TCL = $(VHC_ROOT)/syn/clock_pin.tcl

# Keep DFFHQx4 out of synthesis. It is the only flop cell with a true Q output, so every
# flop without reset maps to it, and the resizer cannot swap it for DFFHQNx1 and an
# inverter later. The platform's own list is repeated, because it assigns the variable.
override DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* DFFHQx4_ASAP7*
export DONT_USE_CELLS

# Repair hold to 40 ps above zero. The output margin of the constraints is also the
# sign-off constraint, so it does not cover what the outputs lose after detailed routing,
# where the extracted clock tree is faster than the one the last hold repair estimated:
# at the flow's default of 0, vhc_egress missed hold at BC by 15.1 ps and vhc_correct by
# 35.8 ps, on output ports. At 40 ps vhc_egress passes with +23.0 ps. The margin applies
# to every endpoint, and 60 ps stopped clock tree synthesis at the resizer's buffer limit.
export HOLD_SLACK_MARGIN ?= 40

# Repair hold at the output ports 40 ps beyond that margin. The last hold repair times the
# clock tree from global routing, and the extracted tree of the final layout came out up to
# 51 ps faster, which only the outputs lose. The hook tightens the minimum output delays
# for the repair alone and restores the sign-off values before anything is reported or
# written.
export VHC_OUTPUT_HOLD_REPAIR_MARGIN ?= 40
export VHC_HOLD_BUFFER_CELLS = */HB*_ASAP7_75t_R
export PRE_CTS_TCL = $(VHC_ROOT)/syn/cts_hooks.tcl
export PRE_GLOBAL_ROUTE_TCL = $(VHC_ROOT)/syn/hold_repair.tcl

# Delay the clock tree at its root to a BC latency in the middle of its range, in the
# designs that block.mk names, with a chain of buffers at the clock pin
export VHC_CLOCK_DELAY_TARGET ?= 0
export VHC_CLOCK_DELAY_CELL = BUFx4_ASAP7_75t_R
