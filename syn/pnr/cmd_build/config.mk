export DESIGN_NAME = rrm_cmd_build

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export CORE_UTILIZATION = 45
