export DESIGN_NAME = rrm_valley

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export CORE_UTILIZATION = 32
