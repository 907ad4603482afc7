# BLOCK PLACEMENT
# The swap loop has about 2,800 pins on each side, so it sits in the middle of the core with an equal
# channel on every side. The Q store and the Givens rotation sit in the middle of the west and north
# channels.
set block [ord::get_db_block]
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $units}]
set core_y [expr {double([$core yMin]) / $units}]
set core_width [expr {double([$core dx]) / $units}]
set core_height [expr {double([$core dy]) / $units}]

proc block_size {name} {
  set master [[[ord::get_db_block] findInst $name] getMaster]
  set units [[ord::get_db_tech] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $units}] [expr {double([$master getHeight]) / $units}]]
}

lassign [block_size u_loop] loop_width loop_height
set loop_x [expr {$core_x + ($core_width - $loop_width) / 2}]
set loop_y [expr {$core_y + ($core_height - $loop_height) / 2}]
place_macro -macro_name u_loop -location [list $loop_x $loop_y] -orientation R0

lassign [block_size u_qstore] width height
place_macro -macro_name u_qstore -orientation R0 \
  -location [list [expr {$core_x + ($loop_x - $core_x - $width) / 2}] [expr {$core_y + ($core_height - $height) / 2}]]

lassign [block_size u_qrot] width height
set north_y [expr {$loop_y + $loop_height}]
place_macro -macro_name u_qrot -orientation R0 \
  -location [list [expr {$core_x + ($core_width - $width) / 2}] \
    [expr {$north_y + ($core_y + $core_height - $north_y - $height) / 2}]]
