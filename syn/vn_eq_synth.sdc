# Design rules of the full-size synthesis only, read after vn_eq.sdc. Layout takes vn_eq.sdc
# alone and repairs fan-out by its own rules.
#
# With at most 10 loads on a net, synthesis builds the buffer trees and sizes the drivers of wide
# nets itself, so that the written netlist can be timed as a whole with its nets as they stand.
set_max_fanout 10 [current_design]
