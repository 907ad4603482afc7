# BLOCK PLACEMENT
# The core block (u_core) sits unrotated in the north-west corner, a channel away from the north and
# west die edges, so that the engine's ports on every edge face the core's pins across a channel free
# of other blocks. The Q store takes the south-east corner and the Givens rotation lies west of it
# along the south edge. Both stay below and east of the core, where no straight route from a core pin
# to the die edge passes, because such a route could only cross them on the one layer above their
# abstracts.
#
# The west channel is 30 um wider than the north one. With 80 um on both sides the detailed router
# stopped with 908 violations in the south-west corner of the core, where the group_r pins of its
# south edge turn west to their ports and the hold buffers of these nets gather.
set block [ord::get_db_block]
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $units}]
set core_y [expr {double([$core yMin]) / $units}]
set core_width [expr {double([$core dx]) / $units}]
set core_height [expr {double([$core dy]) / $units}]
set north_channel 80.0
set west_channel 110.0
set gap 20.0

proc block_size {name} {
  set master [[[ord::get_db_block] findInst $name] getMaster]
  set units [[ord::get_db_tech] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $units}] [expr {double([$master getHeight]) / $units}]]
}

lassign [block_size u_core] array_width array_height
lassign [block_size u_qstore] qstore_width qstore_height
lassign [block_size u_qrot] qrot_width qrot_height

set array_x [expr {$core_x + $west_channel}]
set array_y [expr {$core_y + $core_height - $north_channel - $array_height}]
set qstore_x [expr {$core_x + $core_width - $gap - $qstore_width}]
set qstore_y [expr {$core_y + $gap}]
set qrot_x [expr {$qstore_x - $gap - $qrot_width}]
set qrot_y [expr {$core_y + $gap}]

# The small blocks must clear the core's shadow on the south and east edges.
set east_room [expr {$qrot_x - ($array_x + $array_width)}]
set south_room [expr {$array_y - ($qstore_y + max($qstore_height, $qrot_height))}]
if {$east_room < $gap || $south_room < $gap} {
  error [format "lll_engine_blocks.tcl: a core area %.1f um wide leaves %.1f um east and %.1f um south of it" \
    $core_width $east_room $south_room]
}
puts [format "lll_engine_blocks.tcl: %.1f um east and %.1f um south between the core and the small blocks" \
  $east_room $south_room]

place_macro -macro_name u_core -location [list $array_x $array_y] -orientation R0
place_macro -macro_name u_qstore -location [list $qstore_x $qstore_y] -orientation R0
place_macro -macro_name u_qrot -location [list $qrot_x $qrot_y] -orientation R0
