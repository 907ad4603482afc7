# Reads one copy of the reduction loop, cuts the arithmetic results that steer it and keeps its
# control outputs. Arguments: RTL folder, name.
set rtl [lindex $argv 0]
set name [lindex $argv 1]
set files {}
foreach source {tgl_pkg tgl_lll_pkg tgl_invsqrt tgl_nr_recip tgl_lll_loop} {
  lappend files $rtl/$source.sv
}

yosys read_slang {*}$files --top tgl_lll_loop
yosys hierarchy -top tgl_lll_loop
yosys proc
yosys flatten

# ARITHMETIC CUT
# These registers hold every data value that reaches a control decision: the terms of the Lovasz
# test, the overflow terms, the singular and zero-pair flags, the range flag of a rotated row and
# the saturation of a rotated d, which sets the overflow status and mark_error. A free input takes
# any value the arithmetic could produce, so a property proved with it holds for the loop. The two
# copies of a miter share the inputs, which is exact until their control first differs, and the
# miter proves that it never does. The combinational rho^2 is not cut itself, because the process
# that computes it also reads it.
yosys cd tgl_lll_loop
foreach wire {s5_mu_zero s5_range_over s5_singular s5_pair_zero s5_a2 s5_c2 s5_b3 x2_over \
    swap_d_saturates} {
  yosys rename $wire cut_$wire
}
yosys expose -input w:cut_*

# OBSERVED STATE
yosys rename state obs_state
yosys rename s3_valid obs_s3_valid
yosys rename flush obs_flush
yosys rename s2_valid obs_s2_valid
yosys expose w:obs_*
yosys cd ..

# Only the control outputs stay ports, so the datapath falls away before the memories are mapped.
# The copies of mu are kept against merging in synthesis, and would hold the datapath here.
yosys setattr -unset keep w:s3_mu_rows
yosys delete -port w:r w:t w:tinv w:recip w:d
yosys delete -port w:reduce_r_col w:reduce_t_col w:reduce_tinv_row w:swap_r_* w:swap_t_* \
  w:swap_tinv_* w:swap_d_* w:recip_upper w:recip_lower w:log_cg w:log_sg
yosys opt_clean
yosys memory
yosys opt -fast
yosys rename tgl_lll_loop $name
