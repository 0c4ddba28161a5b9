# no signal wire of the top crosses a block. no buffer can stand over a
# block, and nets routed straight across one (about 420 um) broke the slew
# limit, so M6 and M7 are blocked over the blocks and such nets go round
# them through the channels, where repair can buffer them
set block [ord::get_db_block]
set tech [ord::get_db_tech]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ni {tmg_lane tmg_ro}} {
    continue
  }
  set box [$inst getBBox]
  foreach layer {M6 M7} {
    odb::dbObstruction_create $block [$tech findLayer $layer] \
      [$box xMin] [$box yMin] [$box xMax] [$box yMax]
  }
}
