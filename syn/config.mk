# Layout of one unit on ASAP7 with OpenROAD-flow-scripts
#
# DESIGN_NAME and SYNTH_NETLIST_FILES come from the command line, so every unit
# is laid out from this one file and erm.sdc.

ERM_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(ERM_SYN_DIR)asap7.mk

export PLATFORM = asap7
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(ERM_SYN_DIR)erm.sdc

# The flow loads the slow corner alone, and every timed step adds the fast
# corner in a mode of its own (corner_modes.tcl).
export CORNER = WC
export ADDITIONAL_LEFS = $(ERM_MACRO_LEFS)
export ADDITIONAL_LIBS = $(ERM_MACRO_LIBS)
export ERM_WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ERM_BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

ERM_TIMED_STEPS = FLOORPLAN GLOBAL_PLACE RESIZE REPAIR_TIMING_POST_PLACE CTS \
                  GLOBAL_ROUTE DETAIL_ROUTE FINAL_REPORT
$(foreach step,$(ERM_TIMED_STEPS),$(eval export PRE_$(step)_TCL = $(ERM_SYN_DIR)corner_modes.tcl))

# floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# The macro placer packed the DMA engine's 16 write-back buffer macros into a
# corner of the die with their pins facing the edge, and global routing ran out
# of tracks there with a 2 um halo. A wider halo leaves channels for the pins.
# Routing also moves its short paths from the AXI read data into the first
# register after the last hold repair (0.8 ps short at the fast corner), so
# its hold repair aims 5 ps above zero.
# The AI build's DMA engine routes with the 2 um halo, and with 4 um its FP8
# payload wrapper's ready to the packet builder ended 25 ps late. With a 5 ps
# hold margin, routing took up to 8 ps of hold slack after the last repair,
# into the hold queue's macros and from the host-write port, so its repair
# aims 10 ps above zero. A core utilization of 40% makes room for the extra
# hold buffers, which filled global routing at 45%.
ifeq ($(DESIGN_NAME),erm_dma)
ifeq ($(ERM_LAYOUT_BUILD),ai)
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION = 40
export HOLD_SLACK_MARGIN = 10
else
export MACRO_PLACE_HALO = 4 4
export HOLD_SLACK_MARGIN = 5
endif
endif

ifeq ($(DESIGN_NAME),erm_scratch)
export MACRO_PLACEMENT_TCL = $(ERM_SYN_DIR)scratch_macros.tcl
export TAPCELL_TCL = $(ERM_SYN_DIR)tapcell.tcl
endif

# Units carry 1,024-bit buses on their ports, so pins take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# every signal net must have wire after detailed routing
export POST_DETAIL_ROUTE_TCL = $(ERM_SYN_DIR)route_check.tcl

# fakeram macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*
