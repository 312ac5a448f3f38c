export DESIGN_NAME = rrm_dec_arb

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export CORE_UTILIZATION = 40
