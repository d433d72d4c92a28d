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

# every port is registered on both sides of the boundary, so a fixed share of the cycle
# is left to the neighbour
set data_inputs [list]
foreach port [all_inputs] {
  if {[get_name $port] ne "clk_i" && [get_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}
set_input_delay -clock clk_port -max 1000 $data_inputs
set_input_delay -clock clk_port -min 100 $data_inputs
set_output_delay -clock clk_port -max 1000 [all_outputs]
set_output_delay -clock clk_port -min 100 [all_outputs]

# rst_ni only drives the reset synchronizer, whose first flop may go metastable by design
set_false_path -from [get_ports rst_ni]
