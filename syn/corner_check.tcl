# CORNERS
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}

# ROUTED DESIGN
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(RESULTS_DIR)/6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# SLACK PER CORNER
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner {WC BC} {
  foreach check {max min} {
    set worst [worst_slack -$check -corner $corner]
    set total [total_negative_slack -$check -corner $corner]
    puts $report [format "%s %s worst %.2f total %.2f" $corner $check $worst $total]
  }
}

# ROUTING
# A signal net with two or more pins and no wire was left unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"
close $report

# PORT DELAYS
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints > $::env(REPORTS_DIR)/6_port_delays.rpt
