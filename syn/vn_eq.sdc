# one clock for datapath, buses and registers, in picoseconds
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk_i]

# Port delays are given against a virtual clock of the same period, because the neighbour's
# registers sit on a tree like ours. The router gives it the latency of our tree at each corner,
# so that a port path is not charged the insertion delay on one side only.
create_clock -name clk_port -period $clock_period
# Setup is charged 50 ps for period jitter and for the skew that the ideal clock before the tree
# does not show. Hold compares the launch and capture of one edge, where period jitter cancels, so
# it is charged only the 20 ps of skew and on-chip variation that the extracted tree may miss.
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# Every port is registered on both sides of the boundary, so a fixed share of the cycle is left to
# the neighbour. The least delay of an input is one clock-to-output of the neighbour's register
# (22 ps or more for every flip-flop of the fast corner), and an output must hold its value at
# least as long, which the negative minimum output delay asks of our side.
set port_min_delay 20
set data_inputs [list]
foreach port [all_inputs] {
  if {[get_name $port] ne "clk_i" && [get_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}
set_input_delay -clock clk_port -max 1000 $data_inputs
set_input_delay -clock clk_port -min $port_min_delay $data_inputs
set_output_delay -clock clk_port -max 1000 [all_outputs]
set_output_delay -clock clk_port -min [expr {-$port_min_delay}] [all_outputs]

# In the two builds rst_ni drives only the reset synchronizer, whose first flop may go
# metastable by design. Every other design receives the synchronized reset on rst_ni, so its
# release is timed like a data input, with recovery and removal at every reset pin.
# current_design returns the name in some tools and the design object in others
set design [current_design]
if {![string match vn_* $design]} {
  set design [get_name $design]
}
if {$design in {vn_eq_mem_top vn_eq_stream_top}} {
  set_false_path -from [get_ports rst_ni]
} else {
  set_input_delay -clock clk_port -max 1000 [get_ports rst_ni]
  set_input_delay -clock clk_port -min $port_min_delay [get_ports rst_ni]
}
