export DESIGN_NAME = rrm_soft

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export CORE_UTILIZATION = 35
