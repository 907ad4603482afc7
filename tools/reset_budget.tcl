# RESET REGISTER COUNT
# Each unit has a reset register of its own, and synthesis must not join them, so the count must be the
# one expected.
proc report_reset_count {registers expected out} {
  if {$expected <= 0} {
    error "reset_budget.tcl: no count of reset registers is expected"
  }
  set report [open $out a]
  puts $report "reset registers [llength $registers]"
  puts $report "reset registers expected $expected"
  puts $report "reset count missed [expr {[llength $registers] != $expected}]"
  close $report
}

# RESET NET ENDS
# The loads are followed through buffers and inverters, because synthesis leaves the tree of a wide net to
# layout and may put a repeater behind a register. A net given as through is also followed through every
# other gate up to the next registers or macros, and the gates passed are counted.
proc reset_net_ends {register through} {
  set ends {}
  set gates 0
  array set followed {}
  set drivers [get_pins -of_objects $register -filter {direction == output}]
  while {[llength $drivers] > 0} {
    set loads [get_pins -quiet -of_objects [get_nets -quiet -of_objects $drivers] -filter {direction == input}]
    set cells [get_cells -quiet -of_objects $loads]
    array unset passed
    array unset load_cell
    foreach cell [get_cells -quiet -of_objects $loads -filter {is_buffer == true || is_inverter == true}] {
      set passed([get_full_name $cell]) repeater
    }
    foreach cell $cells {
      set name [get_full_name $cell]
      set load_cell($name) $cell
      if {$through && ![info exists passed($name)] && ![get_property $cell is_macro]
          && [llength [get_pins -quiet -of_objects $cell -filter {is_register_clock == true}]] == 0} {
        set passed($name) gate
      }
    }
    set drivers {}
    foreach pin $loads {
      set name [get_full_name $pin]
      set cell_name [string range $name 0 [expr {[string last / $name] - 1}]]
      if {![info exists passed($cell_name)]} {
        lappend ends $pin
        continue
      }
      if {[info exists followed($cell_name)]} {
        continue
      }
      set followed($cell_name) 1
      if {$passed($cell_name) eq "gate"} {
        incr gates
        if {$gates > 1000} {
          error "reset_budget.tcl: the net of [get_full_name $register] passes more than 1000 gates"
        }
      }
      lappend drivers {*}[get_pins -quiet -of_objects $load_cell($cell_name) -filter {direction == output}]
    }
  }
  return [list $ends $gates]
}

# RESET BUDGET
# A unit's pin lies between its reset register and the ends of the net, so a net that meets the budget at
# its ends meets it at the pin.
proc report_reset_budget {registers budget out {through_registers {}}} {
  set missed 0
  set worst_arrival 0.0
  set worst_through 0.0
  array set through {}
  foreach register $through_registers {
    set through([get_full_name $register]) 1
  }
  foreach name [array names through] {
    if {[lsearch -exact [lmap register $registers {get_full_name $register}] $name] < 0} {
      error "reset_budget.tcl: $name is no reset register"
    }
  }
  set report [open $out a]
  foreach register $registers {
    set name [get_full_name $register]
    set is_through [info exists through($name)]
    lassign [reset_net_ends $register $is_through] ends gates
    if {[llength $ends] == 0} {
      puts $report "reset net $name has no ends"
      incr missed
      continue
    }

    # The slack of a pin also counts the paths that go on through it, so the slack of the budget is read
    # from the report of its own paths.
    set_max_delay $budget -from $register -to $ends
    report_checks -from $register -to $ends -path_count 1 -format end > $out.paths
    set paths [open $out.paths]
    set slack 1e30
    regexp {slack (-?[0-9.]+)} [read $paths] -> slack
    close $paths
    file delete $out.paths
    if {$slack >= 1e30} {
      puts $report "reset net $name untimed"
      incr missed
      continue
    }
    set arrival [expr {$budget - $slack}]
    set worst_arrival [expr {max($worst_arrival, $arrival)}]
    if {$slack < 0} {
      incr missed
    }
    if {$is_through} {
      set worst_through [expr {max($worst_through, $arrival)}]
      puts $report [format "reset net %s through %d gates ends %d arrival %.1f budget %.1f" $name $gates \
        [llength $ends] $arrival $budget]
    } else {
      puts $report [format "reset net %s ends %d arrival %.1f budget %.1f" $name [llength $ends] $arrival \
        $budget]
    }
  }
  puts $report [format "reset worst arrival %.1f" $worst_arrival]
  if {[llength $through_registers] > 0} {
    puts $report [format "reset worst arrival through gates %.1f" $worst_through]
  }
  puts $report [format "reset budget %.1f" $budget]
  puts $report "reset budget missed $missed"
  close $report
}
