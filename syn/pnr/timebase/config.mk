export DESIGN_NAME = rrm_timebase

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# The unit is too small for a floorplan by utilization, because the power
# grid and the pins need a core of some tens of microns.
export DIE_AREA = 0 0 30 30
export CORE_AREA = 2 2 28 28
export PLACE_DENSITY = 0.30
