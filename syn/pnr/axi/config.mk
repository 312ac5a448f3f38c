export DESIGN_NAME = rrm_axi

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# The unit has 1,980 port bits on 690 um^2 of cells, so the pins and not the
# cells set the size of the die.
export DIE_AREA = 0 0 70 70
export CORE_AREA = 2 2 68 68
export PLACE_DENSITY = 0.30
