# Vihren-CAL unit block configuration

# Select the unit from the block name that the top level's flow passes
VHC_UNIT := $(patsubst vhc_%,%,$(DESIGN_NAME))
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Set what differs per unit
# The table manager is nearly all macros, so it packs tighter, which also shortens its
# clock tree
VHC_UTILIZATION_table_mgr = 50
# The register block's hold buffers crowd its output pins, and at 35% global routing
# overflowed after hold repair
VHC_UTILIZATION_ctrl = 20
export CORE_UTILIZATION = $(or $(VHC_UTILIZATION_$(VHC_UNIT)),35)
