# BLOCK PLACEMENT
# The final size reduction sits in the middle of the core with an engine on each of two opposite sides.
# The engines' pins toward it come from their own layout, so the side of each engine that holds most
# of them is turned toward it, and the engines sit east and west of it, or north and south when more
# of these pins lie on their north and south edges. The free room is split so that each channel beside
# the final size reduction is twice as wide as the room at the die edge.
set block [ord::get_db_block]
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $units}]
set core_y [expr {double([$core yMin]) / $units}]
set core_width [expr {double([$core dx]) / $units}]
set core_height [expr {double([$core dy]) / $units}]

# BLOCKS BY MODULE
set final {}
set engines {}
foreach instance [$block getInsts] {
  if {![[$instance getMaster] isBlock]} {
    continue
  }
  switch -glob -- [[$instance getMaster] getName] {
    tgl_lll_final* {lappend final $instance}
    tgl_lll_engine* {lappend engines $instance}
    default {error "lll_blocks.tcl: unexpected block [$instance getName]"}
  }
}
if {[llength $final] != 1 || [llength $engines] != 2} {
  error "lll_blocks.tcl: expected one final size reduction and two engines, found [llength $final] and [llength $engines]"
}
set final [lindex $final 0]
set engines [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $engines]

# ENGINE PINS TOWARD THE FINAL SIZE REDUCTION
# Counted by the edge of the engine's abstract that each pin is nearest to, in R0.
set final_nets [dict create]
foreach iterm [$final getITerms] {
  set net [$iterm getNet]
  if {$net ne "NULL" && [$net getSigType] ni {POWER GROUND}} {
    dict set final_nets [$net getName] 1
  }
}
proc facing_pins {instance final_nets} {
  set master [$instance getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set count [dict create west 0 east 0 south 0 north 0]
  foreach iterm [$instance getITerms] {
    set net [$iterm getNet]
    if {$net eq "NULL" || ![dict exists $final_nets [$net getName]]} {
      continue
    }
    set mpins [[$iterm getMTerm] getMPins]
    if {[llength $mpins] == 0} {
      continue
    }
    set box [[lindex $mpins 0] getBBox]
    set x [expr {([$box xMin] + [$box xMax]) / 2.0}]
    set y [expr {([$box yMin] + [$box yMax]) / 2.0}]
    set side [lindex [lsort -real -index 1 [list [list west $x] [list east [expr {$width - $x}]] \
      [list south $y] [list north [expr {$height - $y}]]]] 0 0]
    dict incr count $side
  }
  return $count
}
set counts [lmap engine $engines {facing_pins $engine $final_nets}]
set across 0
set along 0
foreach count $counts {
  incr across [expr {[dict get $count west] + [dict get $count east]}]
  incr along [expr {[dict get $count south] + [dict get $count north]}]
}
set horizontal [expr {$across >= $along}]
foreach engine $engines count $counts {
  puts "lll_blocks.tcl: [$engine getName] has pins toward the final size reduction on its edges $count"
}

proc block_size {instance} {
  set master [$instance getMaster]
  set units [[ord::get_db_tech] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $units}] [expr {double([$master getHeight]) / $units}]]
}
lassign [block_size $final] final_width final_height
lassign [block_size [lindex $engines 0]] engine_width engine_height

# FINAL SIZE REDUCTION
set final_x [expr {$core_x + ($core_width - $final_width) / 2}]
set final_y [expr {$core_y + ($core_height - $final_height) / 2}]
place_macro -macro_name [$final getName] -location [list $final_x $final_y] -orientation R0

# ENGINES
# The first engine goes west or south, the second east or north, each mirrored where its pins toward
# the final size reduction lie on the far edge.
lassign $engines first second
lassign $counts first_count second_count
if {$horizontal} {
  set free [expr {$core_width - 2 * $engine_width - $final_width}]
  if {$free < 0} {
    error "lll_blocks.tcl: the core is [format %.1f $core_width] um wide, too narrow for the blocks side by side"
  }
  set gap [expr {$free / 3}]
  set y [expr {$core_y + ($core_height - $engine_height) / 2}]
  set first_orientation [expr {[dict get $first_count east] >= [dict get $first_count west] ? "R0" : "MY"}]
  set second_orientation [expr {[dict get $second_count west] >= [dict get $second_count east] ? "R0" : "MY"}]
  place_macro -macro_name [$first getName] -orientation $first_orientation \
    -location [list [expr {$final_x - $gap - $engine_width}] $y]
  place_macro -macro_name [$second getName] -orientation $second_orientation \
    -location [list [expr {$final_x + $final_width + $gap}] $y]
} else {
  set free [expr {$core_height - 2 * $engine_height - $final_height}]
  if {$free < 0} {
    error "lll_blocks.tcl: the core is [format %.1f $core_height] um high, too low for the blocks stacked"
  }
  set gap [expr {$free / 3}]
  set x [expr {$core_x + ($core_width - $engine_width) / 2}]
  set first_orientation [expr {[dict get $first_count north] >= [dict get $first_count south] ? "R0" : "MX"}]
  set second_orientation [expr {[dict get $second_count south] >= [dict get $second_count north] ? "R0" : "MX"}]
  place_macro -macro_name [$first getName] -orientation $first_orientation \
    -location [list $x [expr {$final_y - $gap - $engine_height}]]
  place_macro -macro_name [$second getName] -orientation $second_orientation \
    -location [list $x [expr {$final_y + $final_height + $gap}]]
}
puts "lll_blocks.tcl: [$first getName] $first_orientation, [$second getName] $second_orientation,\
  [expr {$horizontal ? "west and east" : "south and north"}] of [$final getName]"
