export DESIGN_NAME = rrm_health

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export CORE_UTILIZATION = 40
