rtl/tgl_pkg.sv
rtl/tgl_mat_if.sv
rtl/tgl_prep_if.sv
rtl/tgl_qrd_sched_pkg.sv
rtl/tgl_qrd_pkg.sv
rtl/tgl_cordic_stage.sv
rtl/tgl_cordic_chain.sv
rtl/tgl_gain_comp.sv
rtl/tgl_nr_recip.sv
rtl/tgl_isqrt.sv
rtl/tgl_qrd_boundary.sv
rtl/tgl_qrd_unit.sv
rtl/tgl_qrd.sv
