source [file join [file dirname [info script]] corner_modes.tcl]
estimate_parasitics -placement

# Hold is repaired again after the tree, at both corners and with a larger buffer allowance.
# Every register and port path carries the 50 ps of clock uncertainty, so the FIFO units need
# hold buffers on more than half of their cells. The flow's own repair sees the slow corner alone
# and stops at a fifth.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
