source [file join [file dirname [info script]] corner_modes.tcl]
estimate_parasitics -placement

# Hold is repaired again after the tree, at both corners and with a larger buffer allowance,
# because the flow's own repair sees the slow corner alone and stops at a fifth of the cells.
# A unit of little more than glue between black boxes needs several buffers on every path from
# port to port, more than it has cells, so there the repair runs again while it stops at the
# allowance, each time on the grown cell count.
set passes $::env(HOLD_REPAIR_PASSES)
for {set pass 1} {1} {incr pass} {
  set failed [catch {
    repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
  } message]
  if {!$failed} {
    break
  }
  if {$pass >= $passes || ![string match *RSZ-0060* $message]} {
    error $message
  }
}
detailed_placement
check_placement -verbose
