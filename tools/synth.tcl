set options [dict create -params {} -blackboxes {} -box_names modules -dont_use {} -threads 1 -derate 0 -stages 0]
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
if {[dict get $options -stages]} {
  synthesize -stages $out/stages
} else {
  synthesize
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
