# slack at each corner, wiring and size of the routed design, one figure a line
set summary [open $::env(REPORTS_DIR)/6_layout_summary.rpt w]

# worst slack over all path groups
foreach corner $::env(LAYOUT_CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scene $corner -group_path_count 1 \
      -sort_by_slack]
    if {[llength $ends] == 0} {
      puts $summary "${check}_$corner none"
      continue
    }
    set worst ""
    foreach end $ends {
      set slack [sta::time_sta_ui [$end slack]]
      if {$worst eq "" || $slack < $worst} { set worst $slack }
    }
    puts $summary [format "%s_%s %.1f" $check $corner $worst]
  }
}

# cells and their area, without taps, fillers and decaps
set block [ord::get_db_block]
set units [$block getDefUnits]
set cells 0
set macros 0
set hold_buffers 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  # hold repair names its buffers hold<n>
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $units / $units}]
}
set die [$block getDieArea]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary "hold_buffers $hold_buffers"
puts $summary [format "area %.1f" $area]
puts $summary [format "die_area %.1f" [expr {double([$die dx]) * [$die dy] / $units / $units}]]

# a signal net with two or more pins and no wire is unrouted
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "nets $nets"
puts $summary "unrouted $unrouted"
close $summary
