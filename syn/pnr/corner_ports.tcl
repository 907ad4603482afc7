# CLOCKS
set real_clocks {}
set virtual_clocks {}
foreach clock [all_clocks] {
  if {[llength [get_property $clock sources]] > 0} {
    lappend real_clocks [get_name $clock]
  } else {
    lappend virtual_clocks [get_name $clock]
  }
}
if {[llength $real_clocks] != 1} {
  error "corner_ports.tcl: expected one clock with a source, found [llength $real_clocks]"
}
set tree_clock [lindex $real_clocks 0]

# REFERENCE REGISTERS
# A virtual clock has one latency for all corners, so its ports launch at the soonest arrival of any
# corner and are captured at the latest. Each port delay of a virtual clock is therefore moved to the
# clock and measured from the unit's own registers at each corner, as if the neighbours sat on a tree
# like this one. After the floorplan the clock is ideal and any register serves. After the clock tree
# the soonest and latest register of each corner are taken. The registers inside blocks have no clock
# pin here.
set block [ord::get_db_block]
set own_pins {}
foreach pin [all_registers -clock_pins -clock $tree_clock] {
  set instance [$block findInst [get_full_name [get_cells -of_objects $pin]]]
  if {![[$instance getMaster] isBlock]} {
    lappend own_pins $pin
  }
}
if {[llength $own_pins] == 0} {
  error "corner_ports.tcl: no register of the unit's own logic on $tree_clock"
}

# The first arrival of a rising edge is the early one, the second the late one.
proc rise_arrivals {pin corner} {
  sta::redirect_string_begin
  report_arrival -scene $corner -digits 3 $pin
  set text [sta::redirect_string_end]
  if {![regexp {\(\S+ \^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> early late]} {
    error "corner_ports.tcl: no rising arrival at [get_full_name $pin] in $corner"
  }
  return [list $early $late]
}

set soonest_pins {}
set latest_pins {}
foreach corner $::env(CORNERS) {
  set soonest {}
  set latest {}
  foreach pin $own_pins {
    lassign [rise_arrivals $pin $corner] early late
    if {$soonest eq {} || $early < [lindex $soonest 1]} {
      set soonest [list $pin $early]
    }
    if {$latest eq {} || $late > [lindex $latest 1]} {
      set latest [list $pin $late]
    }
  }
  lassign $soonest pin early
  lassign $latest late_pin late
  puts [format "corner_ports.tcl: %s early %.1f at %s, late %.1f at %s" $corner $early \
    [get_full_name $pin] $late [get_full_name $late_pin]]
  lappend soonest_pins [get_full_name $pin]
  lappend latest_pins [get_full_name $late_pin]
}

# An input launches at the latest register for setup and at the soonest for hold, and an output is
# captured at the soonest for setup and at the latest for hold.
set soonest_pins [lsort -unique $soonest_pins]
set latest_pins [lsort -unique $latest_pins]
set reference_pins [dict create input,min $soonest_pins input,max $latest_pins output,max $soonest_pins \
  output,min $latest_pins]

# PORT DELAYS
# The delays are read back from the constraints as written. A delay without -min or -max is both.
set constraint_file [file join $::env(RESULTS_DIR) corner_ports.sdc]
write_sdc -no_timestamp $constraint_file
set file [open $constraint_file]
set lines [split [read $file] "\n"]
close $file
file delete $constraint_file

set groups [dict create]
set moved_ports [dict create]
foreach line $lines {
  if {![regexp {^set_(input|output)_delay (-?[0-9.]+) -clock \[get_clocks \{(\S+)\}\] (.*)\[get_ports \{(.+)\}\]\s*$} \
      $line -> direction value clock options port]} {
    continue
  }
  set referenced [regexp -- {-reference_pin} $options]
  if {!($clock in $virtual_clocks || ($clock eq $tree_clock && $referenced))} {
    continue
  }
  if {[regexp -- {-rise|-fall|-clock_fall|latency_included} $options]} {
    error "corner_ports.tcl: unexpected port delay: $line"
  }
  set kinds {}
  foreach kind {min max} {
    if {[regexp -- "-$kind\\M" $options]} {
      lappend kinds $kind
    }
  }
  if {$kinds eq {}} {
    set kinds {min max}
  }
  foreach kind $kinds {
    dict set groups [list $direction $kind $value] $port 1
  }
  dict set moved_ports [list $direction $port] 1
}
if {[dict size $moved_ports] == 0} {
  error "corner_ports.tcl: no port delay on a virtual clock or a reference register"
}

# A delay set without -add_delay drops every other delay of its port, whatever its clock, and is then
# unset itself. The warning that it gives for each port is expected.
suppress_message STA 9738
dict for {key unused} $moved_ports {
  lassign $key direction port
  set_${direction}_delay 0 -clock $tree_clock [get_ports $port]
  unset_${direction}_delay -clock $tree_clock [get_ports $port]
}
unsuppress_message STA 9738
dict for {key ports} $groups {
  lassign $key direction kind value
  foreach pin [dict get $reference_pins $direction,$kind] {
    set_${direction}_delay $value -clock $tree_clock -$kind -reference_pin [get_pins $pin] -add_delay \
      [get_ports [dict keys $ports]]
  }
}
foreach direction {input output} {
  foreach kind {min max} {
    set count 0
    dict for {key ports} $groups {
      if {[lindex $key 0] eq $direction && [lindex $key 1] eq $kind} {
        incr count [dict size $ports]
      }
    }
    puts "corner_ports.tcl: $count $direction ports, -$kind from [dict get $reference_pins $direction,$kind]"
  }
}
