rtl/tgl_ram_sp_check.sv
rtl/tgl_fifo_check.sv
rtl/tgl_ingress_check.sv
rtl/tgl_qrd_check.sv
rtl/tgl_lll_clean_check.sv
rtl/tgl_lll_check.sv
rtl/tgl_lll_result_check.sv
rtl/tgl_bounds_check.sv
rtl/tgl_ctx_check.sv
rtl/tgl_rot_check.sv
rtl/tgl_kbest_check.sv
rtl/tgl_llr_check.sv
rtl/tgl_egress_check.sv
rtl/tgl_iter_check.sv
formal/tgl_egress_sva.sv
formal/tgl_ingress_re_sva.sv
formal/tgl_ctx_state_sva.sv
formal/tgl_job_table_sva.sv
formal/tgl_order_sva.sv
