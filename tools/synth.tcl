set options [dict create -params {} -blackboxes {} -box_names modules -dont_use {} -threads 1 -derate 0 -stages 0 \
  -port_check 0 -reset_registers {} -reset_count 0 -reset_through {} -reset_share 0 -seed 0]
foreach {name value} $argv {
  dict set options $name $value
}
foreach name {-top -files -sdc -libs -out} {
  if {![dict exists $options $name]} {
    puts stderr "synth.tcl: $name is missing"
    exit 2
  }
}
set top [dict get $options -top]
set out [dict get $options -out]
file mkdir $out

# SOURCES FROM THE FILE LIST
set sources {}
set list_file [open [dict get $options -files]]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_file

# LIBRARIES AND DESIGN
set_thread_count [dict get $options -threads]
read_liberty {*}[dict get $options -libs]
if {[llength [dict get $options -dont_use]] > 0} {
  set_dont_use -quiet [dict get $options -dont_use]
}
set parameters {}
foreach parameter [dict get $options -params] {
  lappend parameters -parameter $parameter
}

# Modules laid out apart stay instances, timed by their own Liberty models.
foreach module [dict get $options -blackboxes] {
  lappend parameters -blackbox $module
}

# Under box names by parameters a box given parameters is written as module__hash, one name for each set
# of values, so that the rows of one module have abstracts of their own.
if {[dict get $options -box_names] eq "parameters"} {
  lappend parameters -boxes_by_parameters
}
read_rtl -top $top {*}$parameters $sources

# Keep every register in its own polarity so that equivalence checks can match stored values.
set_design_rules -same_polarity
link_design $top
read_sdc [dict get $options -sdc]

# The derate lengthens every register-to-register path of the layout estimate, so a met clock keeps that
# share of the period in hand.
set_layout_estimate -figures [list derate [dict get $options -derate]]
# A seed above 0 takes the gates in another order, which moves the result by a few percent either way.
set draw [list -seed [dict get $options -seed]]
if {[dict get $options -stages]} {
  synthesize -stages $out/stages {*}$draw
} else {
  synthesize {*}$draw
}

# RESULTS
write_netlist $out/$top.v
report_design_area > $out/area.rpt
report_cell_usage >> $out/area.rpt
report_memories >> $out/area.rpt
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 20 > $out/timing.rpt
report_wns >> $out/timing.rpt
report_tns >> $out/timing.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt

# PORT TIMING
# A port reads a slack of 1e30 when no timed path starts or ends at it. Such a port is listed as
# untimed if a path reaches it at all, and the make rule fails unless the count is 0. Synthesis times no
# hold, so tools/port_hold.tcl checks the minimum delays on the written netlist and skips the ports that
# are listed here as having no path.
if {[dict get $options -port_check]} {
  set untimed 0
  set report [open $out/ports.rpt w]
  foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
    if {[get_property $port slack_max] < 1e30} {
      continue
    }
    set direction [get_property $port direction]
    if {$direction eq "input"} {
      set ends [get_fanout -from $port -endpoints_only]
    } else {
      set ends [get_fanin -to $port -startpoints_only]
    }
    if {[llength $ends] == 0} {
      puts $report "no path $direction [get_full_name $port]"
    } else {
      puts $report "untimed $direction [get_full_name $port]"
      incr untimed
    }
  }
  puts $report "untimed ports $untimed"
  close $report
}

# RESET PATHS
# The worst slack of the paths from each reset register under ideal clocks, as in timing.rpt, and the worst
# of those paths in reset_paths.rpt.
if {[llength [dict get $options -reset_registers]] > 0} {
  source [file join [file dirname [info script]] reset_budget.tcl]
  set registers [get_cells -quiet [dict get $options -reset_registers]]
  if {[llength $registers] == 0} {
    error "synth.tcl: no reset register matches [dict get $options -reset_registers]"
  }
  set report [open $out/reset.rpt w]
  set worst 1e30
  set untimed 0
  foreach pin [get_pins -of_objects $registers -filter {direction == output}] {
    set slack [get_property $pin slack_max]
    if {$slack < 1e30} {
      set worst [expr {min($worst, $slack)}]
      puts $report [format "reset register %s slack %.1f" [get_full_name $pin] $slack]
    } else {
      puts $report "reset register [get_full_name $pin] untimed"
      incr untimed
    }
  }
  puts $report "reset untimed registers $untimed"
  puts $report [format "reset worst slack %.1f" $worst]
  close $report
  report_reset_count $registers [dict get $options -reset_count] $out/reset.rpt
  report_checks -from $registers -path_count 20 > $out/reset_paths.rpt

  # The budget adds maximum delays, so it comes after every other report.
  if {[dict get $options -reset_share] > 0} {
    set clocks [all_clocks]
    if {[llength $clocks] != 1} {
      error "synth.tcl: the reset budget needs one clock, found [llength $clocks]"
    }
    set through {}
    if {[llength [dict get $options -reset_through]] > 0} {
      set through [get_cells -quiet [dict get $options -reset_through]]
      if {[llength $through] == 0} {
        error "synth.tcl: no reset register matches [dict get $options -reset_through]"
      }
    }
    set budget [expr {[dict get $options -reset_share] * [get_property [lindex $clocks 0] period]}]
    report_reset_budget $registers $budget $out/reset.rpt $through
  }
}
