# PIN PLAN
# In the dispatch the engines sit west and east of the final size reduction, so the inputs and the
# own flags of engine 0 take the west edge and those of engine 1 the east edge, in bus order. What
# an edge cannot hold goes to the nearest quarter of the north and south edges. The group outputs,
# which both engines read, take the middle of the north and south edges. Each stretch of an edge is
# in proportion to its pin count, and a stretch is split into words of 16 pins, each ordered in a
# stretch of its own, so the pins spread evenly. The clock and the reset go where the pin placer
# puts them.
set block [ord::get_db_block]
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set die [$block getDieArea]
set corner_margin 2.0
set word_pins 16
set side_pins 6000

proc bus_bits {name first count} {
  set bits {}
  for {set bit $first} {$bit < $first + $count} {incr bit} {
    lappend bits "$name\[$bit\]"
  }
  return $bits
}

# ENGINE AND SHARED GROUPS
# Word widths per engine, from the ports of tgl_lll_final.
set engine_words {r 4096 t 2048 tinv 2048 recip 384 n 5 zsum 7 start 1 done 1 overflow 1 degenerate 1 group_we 1}
set engine_pins [dict create]
foreach engine {0 1} {
  set pins {}
  foreach {name width} $engine_words {
    lappend pins {*}[bus_bits $name [expr {$engine * $width}] $width]
  }
  dict set engine_pins $engine $pins
}
set shared {}
foreach {name width} {group_r 4096 group_t 2048 group_tinv_row 128 group_j 4} {
  lappend shared {*}[bus_bits $name 0 $width]
}
set shared_half [expr {([llength $shared] + 1) / 2}]

foreach engine {0 1} {
  set pins [dict get $engine_pins $engine]
  set rest [lrange $pins $side_pins end]
  set rest_half [expr {([llength $rest] + 1) / 2}]
  dict set edge_part $engine side [lrange $pins 0 [expr {$side_pins - 1}]]
  dict set edge_part $engine top [lrange $rest 0 [expr {$rest_half - 1}]]
  dict set edge_part $engine bottom [lrange $rest $rest_half end]
}

# STRETCHES PER EDGE
# West to east on the north and south edges, south to north on the west and east edges.
set edges [dict create \
  left [list [dict get $edge_part 0 side]] \
  right [list [dict get $edge_part 1 side]] \
  top [list [dict get $edge_part 0 top] [lrange $shared 0 [expr {$shared_half - 1}]] [dict get $edge_part 1 top]] \
  bottom [list [dict get $edge_part 0 bottom] [lrange $shared $shared_half end] [dict get $edge_part 1 bottom]]]

set placed 0
dict for {edge groups} $edges {
  if {$edge in {left right}} {
    set low [expr {double([$die yMin]) / $units}]
    set high [expr {double([$die yMax]) / $units}]
  } else {
    set low [expr {double([$die xMin]) / $units}]
    set high [expr {double([$die xMax]) / $units}]
  }
  set total 0
  foreach group $groups {
    incr total [llength $group]
  }
  set usable [expr {$high - $low - 2 * $corner_margin}]
  set begin [expr {$low + $corner_margin}]
  foreach group $groups {
    for {set first 0} {$first < [llength $group]} {incr first $word_pins} {
      set word [lrange $group $first [expr {$first + $word_pins - 1}]]
      foreach pin $word {
        if {[$block findBTerm $pin] eq "NULL"} {
          error "lll_final_pins.tcl: no pin $pin"
        }
      }
      set end [expr {$begin + $usable * [llength $word] / $total}]
      set_io_pin_constraint -region [format "%s:%.3f-%.3f" $edge $begin $end] -pin_names $word
      set_io_pin_constraint -group -order -pin_names $word
      set begin $end
    }
  }
  incr placed $total
  puts [format "lll_final_pins.tcl: %d pins on the %s edge, %.1f um apart on average" $total $edge \
    [expr {$usable / $total}]]
}
puts "lll_final_pins.tcl: $placed of [llength [$block getBTerms]] pins planned"
