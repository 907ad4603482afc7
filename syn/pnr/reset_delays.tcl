# DELAYS OF THE CONSTRAINT FILE
# The constraint file leaves the reset ports untimed while their net is unbuffered. Its numbers are read
# back by running it in a second interpreter whose timing commands only record their arguments, so each
# delay stays written in one place.
set sdc_reader [interp create]
$sdc_reader eval {
  set recorded {}
  proc unknown {args} {
    return {}
  }
  proc record {command args} {
    lappend ::recorded [list $command $args]
  }
  foreach command {create_clock set_input_delay set_output_delay} {
    interp alias {} $command {} record $command
  }
}
$sdc_reader eval [list source $::env(PNR_SDC_FILE)]

# INPUT DELAYS OF THE DATA PORTS
set reset_delays [dict create]
foreach call [$sdc_reader eval {set recorded}] {
  lassign $call command arguments
  if {$command ne "set_input_delay"} {
    continue
  }
  foreach kind {-max -min} {
    set position [lsearch -exact $arguments $kind]
    if {$position >= 0} {
      dict set reset_delays $kind [lindex $arguments [expr {$position + 1}]]
    }
  }
}
if {![$sdc_reader eval {info exists reset_names}]} {
  error "reset_delays.tcl: $::env(PNR_SDC_FILE) sets no reset_names"
}
set reset_ports [$sdc_reader eval {set reset_names}]
interp delete $sdc_reader

foreach kind {-max -min} {
  if {![dict exists $reset_delays $kind]} {
    error "reset_delays.tcl: $::env(PNR_SDC_FILE) gives no $kind input delay"
  }
}
# Virtual clocks of port delays have no source and are passed over.
set port_clocks {}
foreach clock [all_clocks] {
  if {[llength [get_property $clock sources]] > 0} {
    lappend port_clocks $clock
  }
}
if {[llength $port_clocks] != 1} {
  error "reset_delays.tcl: expected one clock with a source, found [llength $port_clocks]"
}

# RESET PORTS
foreach name $reset_ports {
  set port [get_ports -quiet $name]
  if {[llength $port] == 0} {
    continue
  }
  foreach kind {-max -min} {
    set_input_delay -clock $port_clocks $kind [dict get $reset_delays $kind] $port
  }
  puts "reset_delays.tcl: $name gets -max [dict get $reset_delays -max] and -min [dict get $reset_delays -min]"
}
