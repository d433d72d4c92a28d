source [file join [file dirname [info script]] corner_modes.tcl]
estimate_parasitics -placement

# Hold is repaired again after the tree, at both corners and with a larger buffer allowance.
# Every register and port path carries the 50 ps of clock uncertainty, so the FIFO units need
# hold buffers on more than a fifth of their cells, where the flow's own repair stops.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
