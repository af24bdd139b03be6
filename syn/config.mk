# Layout of one unit on ASAP7 with OpenROAD-flow-scripts
#
# DESIGN_NAME and SYNTH_NETLIST_FILES come from the command line, so every unit
# is laid out from this one file and erm.sdc.

ERM_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(ERM_SYN_DIR)asap7.mk

export PLATFORM = asap7
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(ERM_SYN_DIR)erm.sdc

# slow corner for synthesis and repair, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(ERM_MACRO_LEFS)
export ADDITIONAL_LIBS = $(ERM_MACRO_LIBS)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Units carry 1,024-bit buses on their ports, so pins take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# every signal net must have wire after detailed routing
export POST_DETAIL_ROUTE_TCL = $(ERM_SYN_DIR)route_check.tcl

# fakeram macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*
