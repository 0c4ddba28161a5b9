# the small build's top places its blocks in three quadrants of the core,
# the lanes at the bottom left and right and the readout lane at the top
# left, with channels of one width between the blocks and along the core
# edges. the top's own cells and memories take the top right quadrant.
#
# the lanes' ports to the host and exec unit stand on their bottom edge and
# those to the crossbar on their left edge, the readout lane's on its top
# and right edges (the pin report below gives each edge). the lanes are
# turned so that their host and exec ports face up, toward the top's logic,
# and their crossbar ports face each other. the readout lane's right edge
# faces the top's logic and its top edge opens on the channel that leads
# there.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set min_channel 40

proc blocks_of {block master} {
  set names {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] getName] eq $master} {
      lappend names [$inst getName]
    }
  }
  return [lsort -dictionary $names]
}
set lanes [blocks_of $block tmg_lane]
set readouts [blocks_of $block tmg_ro]
if {[llength $lanes] != 2 || [llength $readouts] != 1} {
  error "the floorplan takes two lane blocks and one readout lane block, not\
    [llength $lanes] and [llength $readouts]"
}
lassign $lanes left_lane right_lane
set readout [lindex $readouts 0]

proc size_of {block name} {
  set master [[$block findInst $name] getMaster]
  return [list [$master getWidth] [$master getHeight]]
}
lassign [size_of $block $left_lane] left_width left_height
lassign [size_of $block $right_lane] right_width right_height
lassign [size_of $block $readout] readout_width readout_height

# one channel width across the core and one up it
set column [expr {max($left_width, $readout_width)}]
set row [expr {max($left_height, $right_height)}]
set channel_x [expr {([$core dx] - $column - $right_width) / 3}]
set channel_y [expr {([$core dy] - $row - $readout_height) / 3}]
if {min($channel_x, $channel_y) < $min_channel * $dbu} {
  error [format "channels of %.1f um across and %.1f um up the core, under %d um" \
    [expr {double($channel_x) / $dbu}] [expr {double($channel_y) / $dbu}] $min_channel]
}

set left_x [expr {[$core xMin] + $channel_x}]
set right_x [expr {$left_x + $column + $channel_x}]
set bottom_y [expr {[$core yMin] + $channel_y}]
set top_y [expr {$bottom_y + $row + $channel_y}]

# place_macro moves each block by less than a track pitch, so that its pins
# lie on the top's tracks
foreach {name x y orientation} [list \
    $left_lane $left_x $bottom_y R180 \
    $right_lane $right_x $bottom_y MX \
    $readout $left_x $top_y R0] {
  place_macro -macro_name $name -orientation $orientation \
    -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
  set inst [$block findInst $name]
  $inst setPlacementStatus FIRM
}

# pins of each placed block by the edge they stand on
foreach name [list $left_lane $right_lane $readout] {
  set inst [$block findInst $name]
  set box [$inst getBBox]
  array set edges {left 0 right 0 bottom 0 top 0}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    set x [expr {([$pin xMin] + [$pin xMax]) / 2}]
    set y [expr {([$pin yMin] + [$pin yMax]) / 2}]
    set distance [dict create left [expr {$x - [$box xMin]}] right [expr {[$box xMax] - $x}] \
      bottom [expr {$y - [$box yMin]}] top [expr {[$box yMax] - $y}]]
    set edge [lindex [lsort -stride 2 -index 1 -integer $distance] 0]
    incr edges($edge)
  }
  puts [format "block %s %s at %.3f %.3f, pins left %d right %d bottom %d top %d" \
    $name [$inst getOrient] [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}] \
    $edges(left) $edges(right) $edges(bottom) $edges(top)]
}
puts [format "channels of %.1f um across and %.1f um up the core" \
  [expr {double($channel_x) / $dbu}] [expr {double($channel_y) / $dbu}]]

# the macro placer keeps the top's memories in the top right quadrant, one
# channel clear of the blocks, so that they close no channel
set fence_x [expr {$left_x + $column + 2 * $channel_x}]
set fence_y [expr {$bottom_y + $row + 2 * $channel_y}]
set ::env(RTLMP_FENCE_LX) [expr {double($fence_x) / $dbu}]
set ::env(RTLMP_FENCE_LY) [expr {double($fence_y) / $dbu}]
set ::env(RTLMP_FENCE_UX) [expr {double([$core xMax]) / $dbu}]
set ::env(RTLMP_FENCE_UY) [expr {double([$core yMax]) / $dbu}]
