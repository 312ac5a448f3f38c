PNR_HOME := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export SDC_FILE = $(PNR_HOME)/../rrm_top.sdc

# CORNERS
# Setup and hold are repaired and reported at both corners.
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# REGISTER-FILE MACROS
# The macro has one timing view only, so both corners read it.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# The flow's macro placer keeps cells this far off each macro (x then y, in
# um). Rows stop 5 um short of a macro, so the router has room beside the
# dense pin edge of the register file.
export MACRO_PLACE_HALO = 12 4
export MACRO_ROWS_HALO_X = 5
export MACRO_ROWS_HALO_Y = 2
export POST_MACRO_PLACE_TCL = $(PNR_HOME)/macro_pin_access.tcl

# POWER
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

# FLOORPLAN AND PLACEMENT
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# ROUTE
export MIN_ROUTING_LAYER = M2
export MAX_ROUTING_LAYER = M7

# REPORTS
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/figures.tcl
