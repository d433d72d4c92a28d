# Pin groups of a unit whose outputs are wide multiplexers between ports, run before the pins
# are placed. LAYOUT_PIN_GROUP_BUSES names output buses and LAYOUT_PIN_GROUP_BITS a slice width:
# slice m of every named bus, together with the input ports that reach those outputs through
# logic alone and reach no other slice, is placed as one group, so that a select which serves the
# slice and the data of each bit lie beside their outputs. Each bit's own inputs stand next to
# its output, and the inputs shared by the whole slice stand in its middle.

set pg_buses $::env(LAYOUT_PIN_GROUP_BUSES)
set pg_bits $::env(LAYOUT_PIN_GROUP_BITS)
set pg_block [ord::get_db_block]

# input ports in the fan-in of a net through combinational cells
proc pg_cone {net seen_var} {
  upvar 1 $seen_var seen
  set ports {}
  set todo [list $net]
  while {[llength $todo] > 0} {
    set net [lindex $todo end]
    set todo [lrange $todo 0 end-1]
    set id [$net getId]
    if {[info exists seen($id)]} {
      continue
    }
    set seen($id) 1
    foreach bterm [$net getBTerms] {
      if {[$bterm getIoType] eq "INPUT"} {
        lappend ports [$bterm getName]
      }
    }
    foreach iterm [$net getITerms] {
      if {![$iterm isOutputSignal]} {
        continue
      }
      set inst [$iterm getInst]
      if {[[$inst getMaster] isSequential]} {
        continue
      }
      foreach input [$inst getITerms] {
        if {[$input isInputSignal] && [$input getNet] ne "NULL"} {
          lappend todo [$input getNet]
        }
      }
    }
  }
  return [lsort -unique $ports]
}

# the output ports of each slice, by bus and bit
array set pg_outputs {}
set pg_slices {}
foreach bterm [$pg_block getBTerms] {
  set name [$bterm getName]
  if {![regexp {^(\w+)\[(\d+)\]$} $name -> bus bit]} {
    continue
  }
  if {$bus ni $pg_buses} {
    continue
  }
  set slice [expr {$bit / $pg_bits}]
  lappend pg_outputs($slice) [list $bus $bit $name]
  lappend pg_slices $slice
}
set pg_slices [lsort -integer -unique $pg_slices]
if {[llength $pg_slices] == 0} {
  error "pin groups: no output port of the buses $pg_buses"
}

# the fan-in of each output, and the slices that each input reaches
array set pg_fanin {}
array set pg_reach {}
foreach slice $pg_slices {
  foreach output $pg_outputs($slice) {
    set name [lindex $output 2]
    set net [[$pg_block findBTerm $name] getNet]
    array unset seen
    set pg_fanin($name) [pg_cone $net seen]
    foreach port $pg_fanin($name) {
      lappend pg_reach($port) $slice
    }
  }
}

set pg_groups 0
set pg_pins 0
foreach slice $pg_slices {
  # bits in order, each bus's bit with the inputs of that bit alone
  set outputs [lsort -index 1 -integer [lsort -index 0 $pg_outputs($slice)]]
  array unset uses
  foreach output $outputs {
    foreach port $pg_fanin([lindex $output 2]) {
      incr uses($port)
    }
  }
  set shared {}
  set bit_pins {}
  foreach output $outputs {
    set name [lindex $output 2]
    set own {}
    foreach port $pg_fanin($name) {
      if {[llength [lsort -unique $pg_reach($port)]] != 1} {
        continue
      }
      if {$uses($port) > 1} {
        lappend shared $port
      } else {
        lappend own $port
      }
    }
    lappend bit_pins [concat $own [list $name]]
  }
  set shared [lsort -unique $shared]
  set middle [expr {[llength $bit_pins] / 2}]
  set order {}
  array unset placed
  foreach pin [concat {*}[lrange $bit_pins 0 [expr {$middle - 1}]] $shared \
      {*}[lrange $bit_pins $middle end]] {
    if {![info exists placed($pin)]} {
      set placed($pin) 1
      lappend order $pin
    }
  }
  set_io_pin_constraint -group -order -pin_names $order
  incr pg_groups
  incr pg_pins [llength $order]
}
puts "pin groups: $pg_groups groups of $pg_pins pins on the buses $pg_buses"
