# A timing mode for each corner, at every step that times

# A virtual clock has one latency in a mode. With both corners in one mode,
# clk_io spans the earliest fast-corner arrival to the latest slow-corner one,
# and hold repair pads every port path by the difference.
if {[llength [get_scenes]] > 1} {
  return
}

# fast-corner libraries
set read_libs [concat $::env(LIB_FILES)]
foreach lib $::env(ERM_BC_LIB_FILES) {
  if {[lsearch -exact $read_libs $lib] < 0} {
    read_liberty $lib
  }
}

# the step's constraints in each mode
set step_sdc $::env(OBJECTS_DIR)/corner_modes.sdc
write_sdc $step_sdc
read_sdc -mode WC $step_sdc
read_sdc -mode BC $step_sdc
define_scene WC -mode WC -liberty $::env(ERM_WC_LIB_FILES)
define_scene BC -mode BC -liberty $::env(ERM_BC_LIB_FILES)
set_mode WC

# The flow's reports take the corners from CORNERS, which config.mk leaves
# unset so that the flow itself reads the slow corner alone.
set ::env(CORNERS) {WC BC}

# wire values apply to the scenes that exist when they are set
source $::env(PLATFORM_DIR)/setRC.tcl
