export DESIGN_NAME = rrm_hcache

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# The macros with their halos need a core several times their own area.
export CORE_UTILIZATION = 22
