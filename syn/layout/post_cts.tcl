# Hold is repaired again after the tree with a larger buffer allowance. Every register and
# port path carries the 50 ps of clock uncertainty, and the virtual clock of the ports takes
# the earliest arrival over both corners, so the FIFO units need hold buffers on more than a
# fifth of their cells, where the flow's own repair stops.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
