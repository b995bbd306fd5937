# Vihren-CAL unit block configuration

# Select the unit from the block name that the top level's flow passes
VHC_UNIT := $(patsubst vhc_%,%,$(DESIGN_NAME))
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Set what differs per unit
# The table units are nearly all macros, so they pack tighter. At 50% the wide table buses
# of vhc_table_mgr congested global routing beside its slice memories, whose incremental
# pass after hold repair had not finished after 45 minutes, so it takes 40%.
VHC_UTILIZATION_table_mgr = 40
VHC_UTILIZATION_pcd_table = 50
# The register block's hold buffers crowd its output pins, and at 35% global routing
# overflowed after hold repair
VHC_UTILIZATION_ctrl = 20
export CORE_UTILIZATION = $(or $(VHC_UTILIZATION_$(VHC_UNIT)),35)

# Bring the register block's clock tree, about 110 ps deep at BC, closer to the neighbour
# insertion delay of the constraints. Its 400-odd outputs otherwise need hold chains that
# put the reset paths to them 309 ps over the cycle at WC.
VHC_CLOCK_DELAY_ctrl = 200
export VHC_CLOCK_DELAY_TARGET = $(or $(VHC_CLOCK_DELAY_$(VHC_UNIT)),0)
