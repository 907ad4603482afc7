source [file join [file dirname [info script]] lll_engine_plan.tcl]

# PIN GROUPS
# Each group takes a stretch of its edge in proportion to its pin count. The placer packs a group of
# ordered pins at the least spacing, so a group is split into words of 16 pins, each ordered in a
# stretch of its own, which spreads the pins evenly over the group's stretch. Pins that no group names
# (clock, reset, loop control) go where the pin placer puts them.
set block [ord::get_db_block]
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set die [$block getDieArea]
set corner_margin 2.0
set word_pins 16

foreach edge {left right top bottom} {
  set groups [lll_loop_groups $edge]
  set total 0
  foreach group $groups {
    incr total [llength $group]
  }
  if {$edge in {left right}} {
    set low [expr {double([$die yMin]) / $units}]
    set high [expr {double([$die yMax]) / $units}]
  } else {
    set low [expr {double([$die xMin]) / $units}]
    set high [expr {double([$die xMax]) / $units}]
  }
  set usable [expr {$high - $low - 2 * $corner_margin}]
  set begin [expr {$low + $corner_margin}]
  foreach group $groups {
    for {set first 0} {$first < [llength $group]} {incr first $word_pins} {
      set word [lrange $group $first [expr {$first + $word_pins - 1}]]
      set end [expr {$begin + $usable * [llength $word] / $total}]
      set_io_pin_constraint -region [format "%s:%.3f-%.3f" $edge $begin $end] -pin_names $word
      set_io_pin_constraint -group -order -pin_names $word
      set begin $end
    }
  }
  puts [format "loop pins: %d on the %s edge in %d groups" $total $edge [llength $groups]]
}
