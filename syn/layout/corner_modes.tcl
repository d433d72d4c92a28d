# Each corner is timed in a mode of its own. With one mode the virtual clock of the ports gets
# one latency for both corners, the fast corner's hold then meets the slow corner's tree, and
# output hold misses by the difference between the two trees.
if {[llength [get_modes]] > 1} {
  return
}

set corners $::env(LAYOUT_CORNERS)
set constraints $::env(OBJECTS_DIR)/corner_modes.sdc
write_sdc -no_timestamp $constraints

# libraries of the other corners
foreach corner $corners {
  foreach file $::env(${corner}_LIB_FILES) {
    if {$file ni $::env(LIB_FILES)} {
      read_liberty $file
    }
  }
}

# the first scene takes the place of the default one
foreach corner $corners {
  read_sdc -mode $corner $constraints
}
foreach corner $corners {
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}
set scenes [lsort [lmap scene [get_scenes] { get_name $scene }]]
if {$scenes ne [lsort $corners]} {
  error "scenes $scenes, expected $corners"
}
set_mode [lindex $corners 0]

# The flow's metrics report power by the corners that CORNERS names, and stop at a power report
# that names no scene where there are several.
set ::env(CORNERS) $corners

# wire values are set per scene
if {[info exists ::env(LAYER_PARASITICS_FILE)] && $::env(LAYER_PARASITICS_FILE) ne ""} {
  source $::env(LAYER_PARASITICS_FILE)
} else {
  source $::env(PLATFORM_DIR)/setRC.tcl
}
