rtl/tgl_pkg.sv
rtl/tgl_qrd_sched_pkg.sv
rtl/tgl_qrd_pkg.sv
rtl/tgl_kbest_pkg.sv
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
rtl/tgl_ch_rows_if.sv
rtl/tgl_prep_if.sv
rtl/tgl_rb_if.sv
rtl/tgl_re_if.sv
rtl/tgl_rel_if.sv
rtl/tgl_res_if.sv
rtl/tgl_rot_ld_if.sv
rtl/tgl_store_if.sv
rtl/tgl_ram_sp.sv
rtl/tgl_fifo.sv
rtl/tgl_job_table.sv
rtl/tgl_regs.sv
rtl/tgl_cordic_stage.sv
rtl/tgl_cordic_chain.sv
rtl/tgl_gain_comp.sv
rtl/tgl_nr_recip.sv
rtl/tgl_isqrt.sv
rtl/tgl_sort8.sv
rtl/tgl_ingress_re_rsc.sv
rtl/tgl_ingress_re.sv
rtl/tgl_ingress_ch_rows.sv
rtl/tgl_ingress_ch.sv
rtl/tgl_ingress.sv
rtl/tgl_qrd_boundary.sv
rtl/tgl_qrd_unit.sv
rtl/tgl_qrd.sv
rtl/tgl_lll_pkg.sv
rtl/tgl_invsqrt.sv
rtl/tgl_lll_qstore.sv
rtl/tgl_lll_qrot.sv
rtl/tgl_lll_loop.sv
rtl/tgl_lll_final.sv
rtl/tgl_lll_core.sv
rtl/tgl_lll_engine.sv
rtl/tgl_lll.sv
rtl/tgl_bounds.sv
rtl/tgl_prep_pass.sv
rtl/tgl_ctx_state.sv
rtl/tgl_ctx_write.sv
rtl/tgl_ctx_sched.sv
rtl/tgl_ctx_readback.sv
rtl/tgl_ctx.sv
rtl/tgl_rot.sv
rtl/tgl_kbest_enum.sv
rtl/tgl_kbest_child.sv
rtl/tgl_kbest_cache.sv
rtl/tgl_kbest_stage.sv
rtl/tgl_kbest.sv
rtl/tgl_llr_back.sv
rtl/tgl_llr.sv
rtl/tgl_rsc_if.sv
rtl/tgl_apr_if.sv
rtl/tgl_iter_res_if.sv
rtl/tgl_ingress_apr.sv
rtl/tgl_iter_rescore.sv
rtl/tgl_iter.sv
rtl/tgl_egress.sv
rtl/tgl_reset_reg.sv
rtl/tgl_top.sv
