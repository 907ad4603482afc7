# LIBRARIES PER CORNER
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach library $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $library
  }
}

# ROUTED DESIGN
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(RESULTS_DIR)/6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/pnr_check.rpt w]
set block [ord::get_db_block]

# CLOCKS
foreach clock [all_clocks] {
  puts $report [format "clock %s period %.2f" [get_name $clock] [get_property $clock period]]
}

# SLACK PER CORNER
set paths [open $::env(REPORTS_DIR)/pnr_paths.rpt w]
close $paths
foreach corner $::env(CORNERS) {
  foreach {check name} {max setup min hold} {
    set worst [worst_slack -$check -corner $corner]
    set total [total_negative_slack -$check -corner $corner]
    puts $report [format "slack %s %s worst %.2f total %.2f" $corner $name $worst $total]
    report_checks -path_delay $check -corner $corner -group_path_count 3 -format full_clock_expanded \
      -fields {slew cap fanout} -digits 1 >> $::env(REPORTS_DIR)/pnr_paths.rpt
  }
}

# SLACK AT MACRO PINS
# Reported for the units that hold macros, and already part of the slack above.
proc worst_path_slack {check corner args} {
  set paths [find_timing_paths -path_delay $check -corner $corner {*}$args]
  if {[llength $paths] == 0} {
    return "-"
  }
  return [format %.2f [get_property [lindex $paths 0] slack]]
}

set macro_inputs {}
set macro_outputs {}
foreach instance [$block getInsts] {
  if {![[$instance getMaster] isBlock]} {
    continue
  }
  foreach pin [get_pins -of_objects [get_cells [$instance getName]]] {
    if {[get_property $pin is_clock]} {
      continue
    }
    switch [get_property $pin direction] {
      input {lappend macro_inputs $pin}
      output {lappend macro_outputs $pin}
    }
  }
}
if {[llength $macro_inputs] > 0} {
  foreach corner $::env(CORNERS) {
    foreach {check name} {max setup min hold} {
      puts $report [format "macro slack %s %s to %s from %s" $corner $name \
        [worst_path_slack $check $corner -to $macro_inputs] \
        [worst_path_slack $check $corner -through $macro_outputs]]
    }
  }
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $report "nets $signal_nets unrouted $unrouted"

# CELLS AND UTILIZATION
# Fillers, taps and decaps have no function in the libraries and are left out. Area and utilization
# count the macros.
set logic_masters [dict create]
set cells 0
set macros 0
set cell_area 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  set master_name [$master getName]
  if {[$master isBlock]} {
    incr macros
    set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight]}]
    continue
  }
  if {![dict exists $logic_masters $master_name]} {
    set has_function 0
    foreach library_cell [get_lib_cells -quiet */$master_name] {
      foreach pin [get_lib_pins -quiet -of_objects $library_cell] {
        if {[get_property $pin direction] eq "output" && [get_property $pin function] ne ""} {
          set has_function 1
        }
      }
    }
    dict set logic_masters $master_name $has_function
  }
  if {[dict get $logic_masters $master_name]} {
    incr cells
    set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight]}]
  }
}
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]
puts $report [format "cells %d macros %d area %.1f utilization %.1f" $cells $macros \
  [expr {$cell_area / double($units) / $units}] [expr {100.0 * $cell_area / $core_area}]]

# PORT DELAYS
# Every port but the clocks must have a minimum and a maximum delay in the final constraints.
set delays [dict create]
set sdc [open $::env(RESULTS_DIR)/6_final.sdc]
foreach line [split [read $sdc] "\n"] {
  if {![regexp {^set_(input|output)_delay } $line -> direction]} {
    continue
  }
  if {![regexp {\[get_ports (.*)\]\s*$} $line -> pattern]} {
    continue
  }
  set kinds {}
  foreach kind {min max} {
    if {[regexp -- "-$kind\\M" $line]} {
      lappend kinds $kind
    }
  }
  if {$kinds eq {}} {
    set kinds {min max}
  }
  foreach port [get_ports {*}$pattern] {
    foreach kind $kinds {
      dict set delays [get_full_name $port] $direction-$kind 1
    }
  }
}
close $sdc

set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set missing 0
foreach {direction ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {$name in $clock_ports} {
      continue
    }
    foreach kind {min max} {
      if {![dict exists $delays $name $direction-$kind]} {
        incr missing
        puts "port $name has no $kind $direction delay"
      }
    }
  }
}
puts $report "ports [expr {[llength [all_inputs]] + [llength [all_outputs]]}] missing delays $missing"
close $report
