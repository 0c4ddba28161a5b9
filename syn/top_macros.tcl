# the lane and readout lane blocks of the small build's top stand in a row
# along the bottom of the core, the lanes first, with channels of one width
# left and right of every block and below the row. the top's own cells and
# memories take the band above. the blocks' pins can lie on any edge, so
# every edge needs a channel that the nets of its pins can run along.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set min_channel 40

# lanes in the order of their names, then the readout lane
set names {}
foreach master {tmg_lane tmg_ro} {
  set found {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] getName] eq $master} {
      lappend found [$inst getName]
    }
  }
  lappend names {*}[lsort -dictionary $found]
}
if {[llength $names] == 0} {
  error "no lane or readout lane block in [$block getName]"
}

set widths 0
set height 0
foreach name $names {
  set master [[$block findInst $name] getMaster]
  incr widths [$master getWidth]
  set height [expr {max($height, [$master getHeight])}]
}

# tallest of the other macros, which go into the band
set memory 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock] && [lsearch -exact $names [$inst getName]] < 0} {
    set memory [expr {max($memory, [[$inst getMaster] getHeight])}]
  }
}

# block origins on a grid common to the M2 to M5 tracks, the sites and
# the rows, so that the block pins stay on the top's tracks
set grid_x [expr {round(0.432 * $dbu)}]
set grid_y [expr {round(2.16 * $dbu)}]
set channel [expr {([$core dx] - $widths) / ([llength $names] + 1)}]
set channel [expr {$channel / $grid_x * $grid_x}]
set y [expr {([$core yMin] + $channel + $grid_y - 1) / $grid_y * $grid_y}]
set band [expr {[$core yMax] - $y - $height - $channel}]
if {$channel < $min_channel * $dbu || $band < $memory + $min_channel * $dbu} {
  error [format "channels of %.1f um beside the blocks and a band of %.1f um above them leave too little room" \
    [expr {double($channel) / $dbu}] [expr {double($band) / $dbu}]]
}

set x [expr {([$core xMin] + $channel + $grid_x - 1) / $grid_x * $grid_x}]
foreach name $names {
  set inst [$block findInst $name]
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  puts [format "block %s at %.3f %.3f" $name [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
  set x [expr {$x + [[$inst getMaster] getWidth] + $channel}]
}
puts [format "channels of %.1f um beside and below the blocks" [expr {double($channel) / $dbu}]]

# the macro placer keeps the top's memories in the band above the blocks,
# one channel clear of them
set ::env(RTLMP_FENCE_LX) [expr {double([$core xMin]) / $dbu}]
set ::env(RTLMP_FENCE_LY) [expr {double($y + $height + $channel) / $dbu}]
set ::env(RTLMP_FENCE_UX) [expr {double([$core xMax]) / $dbu}]
set ::env(RTLMP_FENCE_UY) [expr {double([$core yMax]) / $dbu}]
