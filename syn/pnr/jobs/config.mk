export DESIGN_NAME = rrm_jobs

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export CORE_UTILIZATION = 45
