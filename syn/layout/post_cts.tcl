source [file join [file dirname [info script]] corner_modes.tcl]
estimate_parasitics -placement

# Hold is repaired again after the tree, at both corners and with a larger buffer allowance,
# because the flow's own repair sees the slow corner alone and stops at a fifth of the cells.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
