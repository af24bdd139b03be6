# One timing mode for each corner, so that the virtual clock of the port delays
# takes the latency of the clock tree at that corner
#
# A virtual clock has one latency in a mode. With both corners in one mode it
# spans the earliest fast-corner arrival to the latest slow-corner one, and
# hold repair pads every port path by the difference. The flow reads the slow
# libraries and the step's constraints into one mode, so each timed step copies
# those constraints into a mode of its own for each corner here.

if {[llength [get_scenes]] > 1} {
  return
}

set read_libs [concat $::env(LIB_FILES)]
foreach lib $::env(ERM_BC_LIB_FILES) {
  if {[lsearch -exact $read_libs $lib] < 0} {
    read_liberty $lib
  }
}

set step_sdc $::env(OBJECTS_DIR)/corner_modes.sdc
write_sdc $step_sdc
read_sdc -mode WC $step_sdc
read_sdc -mode BC $step_sdc
define_scene WC -mode WC -liberty $::env(ERM_WC_LIB_FILES)
define_scene BC -mode BC -liberty $::env(ERM_BC_LIB_FILES)
set_mode WC
set ::env(CORNERS) {WC BC}

# wire values apply to the scenes that exist when they are set
source $::env(PLATFORM_DIR)/setRC.tcl
