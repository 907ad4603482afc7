# Reads one copy of the QR array, cuts the directions its boundary computes and brings the tags,
# the direction registers and the long-lived control state out to ports. Arguments: RTL folder,
# harness folder, name.
set rtl [lindex $argv 0]
set equiv [lindex $argv 1]
set name [lindex $argv 2]
set sources {tgl_pkg tgl_qrd_sched_pkg tgl_qrd_pkg tgl_mat_if tgl_prep_if tgl_cordic_stage
  tgl_cordic_chain tgl_gain_comp tgl_nr_recip tgl_qrd_boundary tgl_qrd_unit tgl_qrd}
set files {}
foreach source $sources {
  lappend files $rtl/$source.sv
}

# The rotation engines only carry data, which the cut replaces, so they are left empty.
yosys read_slang --blackboxed-module tgl_cordic_chain --blackboxed-module tgl_gain_comp \
  {*}$files $equiv/tgl_qrd_flat.sv --top tgl_qrd_flat
yosys hierarchy -top tgl_qrd_flat
yosys proc
yosys flatten
yosys delete t:*tgl_cordic_chain* t:*tgl_gain_comp*

# BOUNDARY CUT
yosys cd tgl_qrd_flat
foreach wire {start_negate first_dir first_dir_last second_dir second_dir_last} {
  yosys rename u_qrd.u_boundary.$wire cut_$wire
}
yosys expose -input w:cut_*

# OBSERVED TAGS AND DIRECTIONS
# Each of the 12 cells has 17 tags of 14 bits, 17 direction pairs and one negate, registers of the
# boundary directions of the last cycle, and its reset stage.
yosys rename u_qrd.u_boundary.start_tag obs_start_tag
foreach signal {op_tag dir_use start_negate lag_negate lag_first lag_second stage_rst_n} \
    width {238 34 1 1 16 16 1} {
  set parts {}
  for {set unit 11} {$unit >= 0} {incr unit -1} {
    lappend parts "\\u_qrd.g_unit\[$unit\].u_unit.$signal"
  }
  yosys add -wire obs_unit_$signal [expr {12 * $width}]
  yosys connect -set obs_unit_$signal [join $parts ,]
}

# LONG-LIVED CONTROL STATE
foreach wire {row_rst_n out_rst_n u_boundary.stage_rst_n phase row_count out_busy token_pipe
    recip_count u_recip.valid_pipe beat draining} {
  yosys rename u_qrd.$wire obs_[string map {. _} $wire]
}
yosys expose w:obs_*
yosys cd ..

# Only the control outputs stay ports, so the datapath falls away before the memories are mapped.
yosys delete -port w:prep_data w:prep_hdr w:prep_status
yosys opt_clean
yosys memory

# BOUNDARY TAGS AND DIRECTION REGISTERS
# Mapping leaves one wire per tag memory, with word k at bit 14 k and unused words on top.
yosys cd tgl_qrd_flat
yosys rename "u_qrd.u_boundary.first_tag\[0\]" obs_first_tags
yosys rename "u_qrd.u_boundary.second_tag\[0\]" obs_second_tags
foreach wire {negate dir_first dir_second} {
  yosys rename u_qrd.u_boundary.$wire obs_$wire
}
yosys expose w:obs_first_tags w:obs_second_tags w:obs_negate w:obs_dir_*
yosys cd ..
yosys opt -fast
yosys rename tgl_qrd_flat $name
