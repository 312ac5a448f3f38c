export DESIGN_NAME = rrm_die_sched

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export CORE_UTILIZATION = 50
