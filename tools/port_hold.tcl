foreach name {HOLD_TOP HOLD_NETLIST HOLD_LIBS HOLD_SDC HOLD_PORTS HOLD_OUT} {
  if {![info exists ::env($name)]} {
    puts stderr "port_hold.tcl: $name is not set"
    exit 2
  }
}

# NETLIST AS WRITTEN
foreach library $::env(HOLD_LIBS) {
  read_liberty $library
}
read_verilog $::env(HOLD_NETLIST)
link_design $::env(HOLD_TOP)
read_sdc $::env(HOLD_SDC)

# PORTS WITHOUT A PATH
# The port check of synthesis lists them, and they need no delays.
set ports_file [open $::env(HOLD_PORTS)]
set ports_text [read $ports_file]
close $ports_file
if {![regexp -line {^untimed ports [0-9]+$} $ports_text]} {
  puts stderr "port_hold.tcl: $::env(HOLD_PORTS) is not a finished port report"
  exit 2
}
array set no_path {}
foreach {line name} [regexp -all -inline -line {^no path (?:input|output) (.+)$} $ports_text] {
  set no_path($name) 1
}

# HOLD AT THE PORTS
# A port reads INF when no hold path starts or ends at it, which is the case without a minimum delay.
set timed 0
set untimed 0
set report [open $::env(HOLD_OUT) w]
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [get_full_name $port]
  if {[info exists no_path($name)]} {
    continue
  }
  set slack [get_property $port slack_min]
  if {[string is double -strict $slack] && $slack < 1e29} {
    incr timed
    continue
  }
  puts $report "untimed hold [get_property $port direction] $name"
  incr untimed
}
puts $report "timed hold ports $timed"
puts $report "untimed hold ports $untimed"
close $report
