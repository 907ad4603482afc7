source [file join [file dirname [info script]] lll_engine_plan.tcl]

# BLOCK PLACEMENT
# The swap loop sits unrotated in the middle of the core with an equal channel on every side, so that
# its pins, placed from the engine's floorplan, face the arrays that drive them. The Q store and the
# Givens rotation sit side by side in one corner of the core, clear of every channel.
set block [ord::get_db_block]
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $units}]
set core_y [expr {double([$core yMin]) / $units}]
set core_width [expr {double([$core dx]) / $units}]
set core_height [expr {double([$core dy]) / $units}]
set gap 30.0

proc block_size {name} {
  set master [[[ord::get_db_block] findInst $name] getMaster]
  set units [[ord::get_db_tech] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $units}] [expr {double([$master getHeight]) / $units}]]
}

# A row that keeps the loop flat has no loop block to place.
if {[$block findInst u_loop] ne "NULL"} {
  lassign [block_size u_loop] loop_width loop_height
  set loop_x [expr {$core_x + ($core_width - $loop_width) / 2}]
  set loop_y [expr {$core_y + ($core_height - $loop_height) / 2}]
  place_macro -macro_name u_loop -location [list $loop_x $loop_y] -orientation R0
}

# CORNER BLOCKS
# The Q store takes the corner and the rotation lies beside it along the same horizontal edge. Both
# have pins on every edge, so they keep a channel to the die edge for those pins and for the engine's
# own ports in front of them.
lassign [block_size u_qstore] qstore_width qstore_height
lassign [block_size u_qrot] qrot_width qrot_height
switch $::lll_qstore_corner {
  south_east { set east 1; set north 0 }
  south_west { set east 0; set north 0 }
  north_east { set east 1; set north 1 }
  north_west { set east 0; set north 1 }
  default { error "unknown corner $::lll_qstore_corner" }
}
if {$east} {
  set qstore_x [expr {$core_x + $core_width - $gap - $qstore_width}]
  set qrot_x [expr {$qstore_x - $gap - $qrot_width}]
} else {
  set qstore_x [expr {$core_x + $gap}]
  set qrot_x [expr {$qstore_x + $qstore_width + $gap}]
}
if {$north} {
  set qstore_y [expr {$core_y + $core_height - $gap - $qstore_height}]
  set qrot_y [expr {$core_y + $core_height - $gap - $qrot_height}]
} else {
  set qstore_y [expr {$core_y + $gap}]
  set qrot_y [expr {$core_y + $gap}]
}
place_macro -macro_name u_qstore -location [list $qstore_x $qstore_y] -orientation R0
place_macro -macro_name u_qrot -location [list $qrot_x $qrot_y] -orientation R0
