# BLOCK PLACEMENT
# The core is cut into a grid of four by four slots the size of an internal unit, with equal channels
# between them and at the core edge. Unit 0, whose state feeds almost every other unit, and the
# boundary cell, whose directions reach every unit, take two of the four middle slots. The other two
# and the east slot beside the boundary cell are left to the own logic. Its output buffer settles
# east of the middle, and its context port of 512 bits needs that slot to reach the edge, because a
# channel between two units could not carry those nets beside the broadcast words. The other eleven
# units take the rest of the ring, ordered so that a unit sits at most three slots from the units
# that feed it.
set block [ord::get_db_block]
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $units}]
set core_y [expr {double([$core yMin]) / $units}]
set core_width [expr {double([$core dx]) / $units}]
set core_height [expr {double([$core dy]) / $units}]

# BLOCK INSTANCES
set block_names [dict create]
foreach instance [$block getInsts] {
  if {![[$instance getMaster] isBlock]} {
    continue
  }
  set name [$instance getName]
  if {[regexp {g_unit\D*(\d+)\D.*u_unit} $name -> index]} {
    dict set block_names $index $name
  } elseif {[string match *u_boundary* $name]} {
    dict set block_names boundary $name
  } elseif {[string match *u_recip* $name]} {
    dict set block_names recip $name
  } else {
    error "qrd_blocks.tcl: block $name has no slot"
  }
}

proc block_size {name} {
  set master [[[ord::get_db_block] findInst $name] getMaster]
  set units [[ord::get_db_tech] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $units}] [expr {double([$master getHeight]) / $units}]]
}

# GRID
# Slot (column, row) from the lower left corner
set slots [dict create \
  11 {0 0} 1 {1 0} 2 {2 0} 8 {3 0} \
  10 {0 1} 0 {1 1} boundary {2 1} \
  7 {0 2} 9 {3 2} \
  6 {0 3} 4 {1 3} 3 {2 3} 5 {3 3}]
foreach key [concat [dict keys $slots] recip] {
  if {![dict exists $block_names $key]} {
    error "qrd_blocks.tcl: no block for $key"
  }
}
lassign [block_size [dict get $block_names 0]] slot_width slot_height
set channel_x [expr {($core_width - 4 * $slot_width) / 5}]
set channel_y [expr {($core_height - 4 * $slot_height) / 5}]
if {$channel_x <= 0 || $channel_y <= 0} {
  error "qrd_blocks.tcl: the core of $core_width x $core_height um leaves no channels"
}
puts "qrd_blocks.tcl: slots of $slot_width x $slot_height um, channels of $channel_x x $channel_y um"

proc slot_origin {column row} {
  upvar core_x core_x core_y core_y slot_width slot_width slot_height slot_height
  upvar channel_x channel_x channel_y channel_y
  return [list [expr {$core_x + $channel_x + $column * ($slot_width + $channel_x)}] \
    [expr {$core_y + $channel_y + $row * ($slot_height + $channel_y)}]]
}

# UNITS
dict for {key slot} $slots {
  if {$key eq "boundary"} {
    continue
  }
  place_macro -macro_name [dict get $block_names $key] -location [slot_origin {*}$slot] -orientation R0
}

# BOUNDARY CELL
# Its slot corner at the middle of the core, next to unit 0 and the own logic
lassign [block_size [dict get $block_names boundary]] width height
lassign [slot_origin 2 1] x y
place_macro -macro_name [dict get $block_names boundary] -location [list $x [expr {$y + $slot_height - $height}]] \
  -orientation R0

# RECIPROCAL
# In the middle of the own logic slot above the boundary cell, which feeds it through the output stage
lassign [block_size [dict get $block_names recip]] width height
lassign [slot_origin 2 2] x y
place_macro -macro_name [dict get $block_names recip] -orientation R0 \
  -location [list [expr {$x + ($slot_width - $width) / 2}] [expr {$y + ($slot_height - $height) / 2}]]
