export DESIGN_NAME = rrm_xor

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export CORE_UTILIZATION = 50
