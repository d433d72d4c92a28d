set top ""
set netlist ""
set sdc ""
set libs {}

# arguments
set words $argv
while {[llength $words] > 0} {
  set words [lassign $words option value]
  switch -- $option {
    -top { set top $value }
    -netlist { set netlist $value }
    -sdc { set sdc $value }
    -lib { lappend libs $value }
    default { error "synth_whole.tcl: unknown option $option" }
  }
}
foreach {name value} [list -top $top -netlist $netlist -sdc $sdc -lib $libs] {
  if {$value eq ""} { error "synth_whole.tcl: $name is required" }
}

# The written netlist is linked as it stands, with every module flattened into one timing
# graph, so paths that cross the borders of modules built apart are timed like any other.
read_liberty $libs
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc

# Synthesis leaves the clock and the asynchronous reset nets to layout, which builds a tree for
# each. Both are therefore timed as ideal here: the clock by the reports' ideal clocks, and every
# net that reaches an asynchronous set or clear pin of a register by set_ideal_network. Data nets
# carry the buffer trees of synthesis. The release of the reset is timed with recovery and removal
# at every reset pin in the layout of each unit.
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] == 0} { error "synth_whole.tcl: no asynchronous reset pin in $top" }
set reset_nets [get_nets -of_objects $reset_pins]
if {[llength $reset_nets] == 0} { error "synth_whole.tcl: no net at the reset pins of $top" }
set_ideal_network $reset_nets
puts "ideal reset nets [llength $reset_nets], pins [llength $reset_pins]"

puts "== whole $top"
report_worst_slack
report_checks -path_count 5 -format end
puts "== end $top"

# every failing endpoint, and the full worst paths, for splitting the nets behind them
set folder [file dirname $netlist]
report_checks -path_count 1000000 -slack_max 0 -format end > $folder/whole_ends.txt
report_checks -path_count 20000 -slack_max 0 > $folder/whole_paths.txt
