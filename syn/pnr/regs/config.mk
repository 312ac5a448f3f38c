export DESIGN_NAME = rrm_regs

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export CORE_UTILIZATION = 40
