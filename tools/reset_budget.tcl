# RESET NET ENDS
# The loads are followed through buffers and inverters, because synthesis leaves the tree of a wide net to
# layout and may put a repeater behind a register.
proc reset_net_ends {registers} {
  set ends {}
  set drivers [get_pins -of_objects $registers -filter {direction == output}]
  while {[llength $drivers] > 0} {
    set loads [get_pins -quiet -of_objects [get_nets -quiet -of_objects $drivers] -filter {direction == input}]
    set repeaters [get_cells -quiet -of_objects $loads -filter {is_buffer == true || is_inverter == true}]
    array unset repeater
    foreach cell $repeaters {
      set repeater([get_full_name $cell]) 1
    }
    foreach pin $loads {
      set name [get_full_name $pin]
      if {![info exists repeater([string range $name 0 [expr {[string last / $name] - 1}]])]} {
        lappend ends $pin
      }
    }
    set drivers [get_pins -quiet -of_objects $repeaters -filter {direction == output}]
  }
  return $ends
}

# RESET BUDGET
# A unit's pin lies between its reset register and the ends of the net, so a net that meets the budget at
# its ends meets it at the pin.
proc report_reset_budget {registers budget out} {
  set missed 0
  set worst_arrival 0.0
  set report [open $out a]
  foreach register $registers {
    set ends [reset_net_ends $register]
    if {[llength $ends] == 0} {
      puts $report "reset net [get_full_name $register] has no ends"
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
      puts $report "reset net [get_full_name $register] untimed"
      incr missed
      continue
    }
    set arrival [expr {$budget - $slack}]
    set worst_arrival [expr {max($worst_arrival, $arrival)}]
    if {$slack < 0} {
      incr missed
    }
    puts $report [format "reset net %s ends %d arrival %.1f budget %.1f" [get_full_name $register] [llength $ends] \
      $arrival $budget]
  }
  puts $report [format "reset worst arrival %.1f" $worst_arrival]
  puts $report [format "reset budget %.1f" $budget]
  puts $report "reset budget missed $missed"
  close $report
}
