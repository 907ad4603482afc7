set options [dict create -inputs {} -outputs {}]
foreach {name value} $argv {
  dict set options $name $value
}
foreach name {-top -netlist -libs -sdc -instance -out} {
  if {![dict exists $options $name]} {
    puts stderr "port_times.tcl: $name is missing"
    exit 2
  }
}
set instance [dict get $options -instance]

# NETLIST AS WRITTEN
read_liberty {*}[dict get $options -libs]
read_verilog [dict get $options -netlist]
link_design -as_written [dict get $options -top]
read_sdc [dict get $options -sdc]

# WORST SLACK PER PIN GROUP
# A pin that no path reaches reads 1e30 and is left out, so a group without a timed pin has no line.
set report [open [dict get $options -out] w]
foreach direction {input output} {
  foreach group [dict get $options -${direction}s] {
    set pins [get_pins -quiet "$instance/$group\[*\]"]
    if {[llength $pins] == 0} {
      set pins [get_pins -quiet "$instance/$group"]
    }
    set worst {}
    set worst_pin {}
    set timed 0
    foreach pin $pins {
      set slack [get_property $pin slack_max]
      if {$slack >= 1e29} {
        continue
      }
      incr timed
      if {$worst eq {} || $slack < $worst} {
        set worst $slack
        set worst_pin [get_full_name $pin]
      }
    }
    if {$timed > 0} {
      puts $report [format "%s %s pins %d timed %d slack %.1f at %s" $direction $group [llength $pins] $timed \
        $worst $worst_pin]
    }
  }
}
close $report
