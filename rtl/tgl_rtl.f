rtl/tgl_pkg.sv
rtl/tgl_cand_if.sv
rtl/tgl_credit_if.sv
rtl/tgl_ctl_if.sv
rtl/tgl_ctr_if.sv
rtl/tgl_ctx_ch_if.sv
rtl/tgl_ctx_re_if.sv
rtl/tgl_evt_if.sv
rtl/tgl_job_if.sv
rtl/tgl_kb_ld_if.sv
rtl/tgl_llr_ld_if.sv
rtl/tgl_mat_if.sv
rtl/tgl_prep_if.sv
rtl/tgl_rb_if.sv
rtl/tgl_re_if.sv
rtl/tgl_rel_if.sv
rtl/tgl_res_if.sv
rtl/tgl_rot_ld_if.sv
rtl/tgl_ram_sp.sv
rtl/tgl_job_table.sv
rtl/tgl_regs.sv
