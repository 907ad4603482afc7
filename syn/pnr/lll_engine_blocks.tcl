# BLOCK PLACEMENT
# The core block (u_core) sits unrotated in the middle of the die, so that every edge of it faces a die
# edge across a channel of the same width, and the engine's ports on each edge spread out from the core's
# pins in both directions. The Q store and the Givens rotation take the south-east corner, outside the
# core's shadow on every side, because a straight route from a core pin to the die edge could only cross
# them on the one layer above their abstracts.
#
# With the core in the north-west corner and channels of 80 um and 110 um, the 16-bit core's pins on
# those edges had to spread along a die edge twice their length inside the narrow channels, and global
# routing stopped with the worst overflow at the core's corners.
set block [ord::get_db_block]
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $units}]
set core_y [expr {double([$core yMin]) / $units}]
set core_width [expr {double([$core dx]) / $units}]
set core_height [expr {double([$core dy]) / $units}]
set gap 10.0  ; # at the die edge, between the small blocks and around the core's shadow

proc block_size {name} {
  set master [[[ord::get_db_block] findInst $name] getMaster]
  set units [[ord::get_db_tech] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $units}] [expr {double([$master getHeight]) / $units}]]
}

lassign [block_size u_core] array_width array_height
lassign [block_size u_qstore] qstore_width qstore_height
lassign [block_size u_qrot] qrot_width qrot_height

set array_x [expr {$core_x + ($core_width - $array_width) / 2}]
set array_y [expr {$core_y + ($core_height - $array_height) / 2}]

# SMALL BLOCKS
# The Q store sits in the corner, and the Givens rotation west of it when both fit beside each other
# east of the core, else north of it.
set qstore_x [expr {$core_x + $core_width - $gap - $qstore_width}]
set qstore_y [expr {$core_y + $gap}]
set east_edge [expr {$array_x + $array_width + $gap}]
if {$qstore_x - $gap - $qrot_width >= $east_edge} {
  set qrot_x [expr {$qstore_x - $gap - $qrot_width}]
  set qrot_y $qstore_y
} else {
  set qrot_x [expr {$core_x + $core_width - $gap - $qrot_width}]
  set qrot_y [expr {$qstore_y + $qstore_height + $gap}]
}

# Both must clear the core's shadow on the south and east edges.
set east_room [expr {min($qstore_x, $qrot_x) - ($array_x + $array_width)}]
set south_room [expr {$array_y - max($qstore_y + $qstore_height, $qrot_y + $qrot_height)}]
if {$east_room < $gap || $south_room < $gap} {
  error [format "lll_engine_blocks.tcl: a core area %.1f um wide leaves %.1f um east and %.1f um south of the core" \
    $core_width $east_room $south_room]
}
puts [format "lll_engine_blocks.tcl: channels of %.1f um by %.1f um around the core, %.1f um east and %.1f um south of it to the small blocks" \
  [expr {$array_x - $core_x}] [expr {$array_y - $core_y}] $east_room $south_room]

place_macro -macro_name u_core -location [list $array_x $array_y] -orientation R0
place_macro -macro_name u_qstore -location [list $qstore_x $qstore_y] -orientation R0
place_macro -macro_name u_qrot -location [list $qrot_x $qrot_y] -orientation R0
