# Macros are set in rows, all turned alike, with a channel on the pin side of every macro. The
# register-file macros have their signal pins on one short edge, on every second or third track
# of it, and obstruct every layer up to M4. The router can reach them only from a channel that
# no other macro, die edge or pin edge shares.
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_width [ord::dbu_to_microns [$core dx]]
set core_height [ord::dbu_to_microns [$core dy]]

set by_name [dict create]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    dict set by_name [$inst getName] $inst
  }
}
set macros [lmap name [lsort -dictionary [dict keys $by_name]] { dict get $by_name $name }]
set count [llength $macros]
if {$count == 0} {
  return
}

set master [[lindex $macros 0] getMaster]
set width [ord::dbu_to_microns [$master getWidth]]
set height [ord::dbu_to_microns [$master getHeight]]
set min_channel 6.0

# fewest rows that leave every macro its channel
set rows 1
while {1} {
  set per_row [expr {int(ceil(double($count) / $rows))}]
  set channel [expr {($core_width - $per_row * $width) / ($per_row + 0.5)}]
  if {$channel >= $min_channel} {
    break
  }
  incr rows
  if {$rows * $height > $core_height} {
    error "[llength $macros] macros of $width by $height um find no channels of $min_channel um"
  }
}
set row_gap [expr {($core_height - $rows * $height) / ($rows + 1)}]

# Signal pins are on the left edge in R0, each centred 0.012 um past a multiple of 0.048 um.
# The edge is set at 0.123 um past a multiple of 0.144 um, where no M3 track (0.009 um past
# 0.036 um steps) and no M5 track (0.012 um past 0.048 um steps) crosses a pin, so that every
# pin is reached along its M4 track. A via on a pin would reach into the macro's power stripe
# 0.024 um further in. The bottom edge on a multiple of 0.048 um puts the pins on M4 tracks.
set track_period 0.144
set edge_offset 0.123
set pin_step 0.048
set index 0
foreach inst $macros {
  set row [expr {$index / $per_row}]
  set column [expr {$index % $per_row}]
  set x [expr {$core_left + ($column + 1) * $channel + $column * $width}]
  set y [expr {$core_bottom + ($row + 1) * $row_gap + $row * $height}]
  set x [expr {round(($x - $edge_offset) / $track_period) * $track_period + $edge_offset}]
  set y [expr {round($y / $pin_step) * $pin_step}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0 -exact
  $inst setPlacementStatus FIRM
  incr index
}
puts "placed $count macros in $rows rows with channels of [format %.2f $channel] um"
