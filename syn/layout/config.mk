# one configuration for every unit, with the unit and its netlist given on the command line
LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export VERILOG_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)/../vn_eq.sdc

# RAM macros that the netlist instantiates
LAYOUT_MACROS := $(sort $(shell grep -ohE '\<fake(ram7|regfile)_[0-9x]+\>' $(LAYOUT_NETLIST) 2>/dev/null))
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export PRE_FLOORPLAN_TCL = $(LAYOUT_DIR)/pre_floorplan.tcl
export MACRO_PLACE_HALO = 2 2

# Units whose register-file macros have all their signal pins on one short edge get rows of
# their own, with a channel on each pin side, and a die that leaves these channels 6 um or more.
MACRO_PLACEMENT_TCL_vn_adapt_hist = $(LAYOUT_DIR)/macro_rows.tcl
UTILIZATION_vn_adapt_hist = 30
MACRO_PLACEMENT_TCL_vn_bps_window = $(LAYOUT_DIR)/macro_rows.tcl
UTILIZATION_vn_bps_window = 30
MACRO_PLACEMENT_TCL_vn_adapt_grad_mimo = $(LAYOUT_DIR)/macro_rows.tcl
MACRO_PLACEMENT_TCL_vn_adapt_grad_bfly = $(LAYOUT_DIR)/macro_rows.tcl
export MACRO_PLACEMENT_TCL = $(MACRO_PLACEMENT_TCL_$(LAYOUT_UNIT))

# Setup is timed at the slow corner and hold at both. The flow's own CORNERS would put both
# corners in one mode, where the ports' virtual clock takes one latency for both trees. The flow
# therefore reads the slow corner alone, and corner_modes.tcl gives each corner its own mode from
# the tree onwards.
export CORNER = WC
export LAYOUT_CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export PRE_GLOBAL_ROUTE_TCL = $(LAYOUT_DIR)/corner_modes.tcl
export PRE_FINAL_REPORT_TCL = $(LAYOUT_DIR)/corner_modes.tcl

# Units whose ports need a longer die edge than their cells give at 45%. At these figures every
# port finds a pin slot on every track.
UTILIZATION_vn_adapt_ctap = 6
UTILIZATION_vn_adapt_sched = 2
UTILIZATION_vn_adapt_snap = 8
UTILIZATION_vn_adapt_grad_drain = 22
UTILIZATION_vn_ingest = 30
UTILIZATION_vn_resampler = 25

# Units that hold little but the glue between black boxes need a die for their pins alone, with
# every port on a track of its own and a quarter to spare. The figure is the side of the die in um.
DIE_SIDE_vn_eq_mem_top = 42
DIE_SIDE_vn_eq_stream_top = 40
DIE_SIDE_vn_eq_core = 36
DIE_SIDE_vn_adapt_cal = 285
DIE_SIDE_vn_adapt_grad = 500
DIE_SIDE_vn_adapt_short = 510
DIE_SIDE_vn_adapt = 880

# vn_adapt's own logic has about 99,000 ports, most of them its boxes' pins. On the two pin
# layers of the platform they need a die of 1,500 um a side, across which a path from port to
# port cannot meet its share of the clock. With pins on the two upper signal layers too, a die of
# 880 um a side has 128,092 pin slots, a fifth of them to spare.
IO_PLACER_H_vn_adapt = M4 M6
IO_PLACER_V_vn_adapt = M5 M7
ifneq ($(IO_PLACER_H_$(LAYOUT_UNIT)),)
export IO_PLACER_H = $(IO_PLACER_H_$(LAYOUT_UNIT))
export IO_PLACER_V = $(IO_PLACER_V_$(LAYOUT_UNIT))
endif

# A glue unit whose outputs are wide multiplexers between black boxes has each slice of those
# outputs placed with the box pins that feed it (pin_groups.tcl): the slice of vn_adapt is one tap
# of one butterfly filter, with its copies of the select and masks.
PIN_GROUP_BUSES_vn_adapt = bfly_inc_o bfly_wr_o
PIN_GROUP_BITS_vn_adapt = 64
ifneq ($(PIN_GROUP_BUSES_$(LAYOUT_UNIT)),)
export PRE_IO_PLACEMENT_TCL = $(LAYOUT_DIR)/pin_groups.tcl
export LAYOUT_PIN_GROUP_BUSES = $(PIN_GROUP_BUSES_$(LAYOUT_UNIT))
export LAYOUT_PIN_GROUP_BITS = $(PIN_GROUP_BITS_$(LAYOUT_UNIT))
endif

ifneq ($(DIE_SIDE_$(LAYOUT_UNIT)),)
export HOLD_REPAIR_PASSES = 6
export DIE_AREA = 0 0 $(DIE_SIDE_$(LAYOUT_UNIT)) $(DIE_SIDE_$(LAYOUT_UNIT))
export CORE_AREA = 5 5 $(shell expr $(DIE_SIDE_$(LAYOUT_UNIT)) - 5) $(shell expr $(DIE_SIDE_$(LAYOUT_UNIT)) - 5)
else
export HOLD_REPAIR_PASSES = 1
export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(LAYOUT_UNIT)),45)
endif
export PLACE_DENSITY_LB_ADDON ?= 0.10
export TNS_END_PERCENT = 100

# Hold is repaired before detailed routing. The margin covers what routing then adds to the
# clock of a RAM macro, whose Liberty hold time is 50 ps.
export HOLD_SLACK_MARGIN = 30
export POST_CTS_TCL = $(LAYOUT_DIR)/post_cts.tcl

# per-corner slack, wiring and size after extraction
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/corner_report.tcl

# The bus units have more ports than a die of their cell area has pin slots at every second
# track, so pins may take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
