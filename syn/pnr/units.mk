# UNITS
# Each unit is laid out on its own, with the same configuration and constraint file. A row gives the
# top module, its parameters, the core utilization in percent, the macros that the unit holds and the
# control outputs that must be known once its synthesized netlist leaves reset (none: not simulated).
PNR_UNITS ?= kbest_leaf ctx_state kbest_root bounds regs invsqrt sort8 nr_recip isqrt ctx_sched gain_comp

# Tree search, leaf stage at full size
PNR_TOP_kbest_leaf := tgl_kbest_stage
PNR_PARAMS_kbest_leaf := LEVEL=0 ROOT=0
PNR_UTIL_kbest_leaf := 40
PNR_MACROS_kbest_leaf :=
PNR_RESET_OUTPUTS_kbest_leaf :=

# Tree search, root stage at full size
PNR_TOP_kbest_root := tgl_kbest_stage
PNR_PARAMS_kbest_root := LEVEL=15 ROOT=1
PNR_UTIL_kbest_root := 40
PNR_MACROS_kbest_root :=
PNR_RESET_OUTPUTS_kbest_root :=

# Context states and owners, both banks of 273 PRBs
PNR_TOP_ctx_state := tgl_ctx_state
PNR_PARAMS_ctx_state :=
PNR_UTIL_ctx_state := 40
PNR_MACROS_ctx_state :=
PNR_RESET_OUTPUTS_ctx_state := claim_free ready_done query_state query_owner readback_state readback_owner

# Lattice bounds per level
PNR_TOP_bounds := tgl_bounds
PNR_PARAMS_bounds :=
PNR_UTIL_bounds := 40
PNR_MACROS_bounds :=
PNR_RESET_OUTPUTS_bounds :=

# Registers with the job table, whose memory is a macro
PNR_TOP_regs := tgl_regs
PNR_PARAMS_regs :=
PNR_UTIL_regs := 40
PNR_MACROS_regs := fakeram7_256x34
PNR_RESET_OUTPUTS_regs :=

# Context read scheduler
PNR_TOP_ctx_sched := tgl_ctx_sched
PNR_PARAMS_ctx_sched :=
PNR_UTIL_ctx_sched := 40
PNR_MACROS_ctx_sched :=
PNR_RESET_OUTPUTS_ctx_sched := rot_read tree_read tree_busy_ahead llr_read xform_read

# Shift-and-add inverse square root of the reduction
PNR_TOP_invsqrt := tgl_invsqrt
PNR_PARAMS_invsqrt :=
PNR_UTIL_invsqrt := 40
PNR_MACROS_invsqrt :=
PNR_RESET_OUTPUTS_invsqrt :=

# Newton-Raphson reciprocal, as the QR array and the reduction use it
PNR_TOP_nr_recip := tgl_nr_recip
PNR_PARAMS_nr_recip := IN_W=16 FI=10 FO=14 WO=24
PNR_UTIL_nr_recip := 40
PNR_MACROS_nr_recip :=
PNR_RESET_OUTPUTS_nr_recip := out_valid

# Integer square root
PNR_TOP_isqrt := tgl_isqrt
PNR_PARAMS_isqrt :=
PNR_UTIL_isqrt := 40
PNR_MACROS_isqrt :=
PNR_RESET_OUTPUTS_isqrt := out_valid

# Eight-key sorting network
PNR_TOP_sort8 := tgl_sort8
PNR_PARAMS_sort8 :=
PNR_UTIL_sort8 := 40
PNR_MACROS_sort8 :=
PNR_RESET_OUTPUTS_sort8 := out_valid

# CORDIC gain compensation with the folded iteration
PNR_TOP_gain_comp := tgl_gain_comp
PNR_PARAMS_gain_comp :=
PNR_UTIL_gain_comp := 40
PNR_MACROS_gain_comp :=
PNR_RESET_OUTPUTS_gain_comp :=

# CONTROL UNITS
PNR_UNITS += qrd_boundary qrd_unit cordic_chain lll_qrot lll_qstore ingress_ch ingress_ch_rows ingress_re ingress_apr job_table ctx_write \
  fifo_job fifo_entry fifo_side fifo_llr

# QR array, boundary cell with its CORDIC chains and gain compensation
PNR_TOP_qrd_boundary := tgl_qrd_boundary
PNR_PARAMS_qrd_boundary :=
PNR_UTIL_qrd_boundary := 40
PNR_MACROS_qrd_boundary :=
PNR_RESET_OUTPUTS_qrd_boundary := out_valid

# QR array, internal unit 0 with its CORDIC chains and gain compensation
PNR_TOP_qrd_unit := tgl_qrd_unit
PNR_PARAMS_qrd_unit := UNIT=0
PNR_UTIL_qrd_unit := 40
PNR_MACROS_qrd_unit :=
PNR_RESET_OUTPUTS_qrd_unit := out_valid

# CORDIC chain with the one-iteration head stage, in vectoring mode
PNR_TOP_cordic_chain := tgl_cordic_chain
PNR_PARAMS_cordic_chain := W=28 FIRST=0 STAGES=7 HEAD=1 VECTORING=1
PNR_UTIL_cordic_chain := 40
PNR_MACROS_cordic_chain :=
PNR_RESET_OUTPUTS_cordic_chain :=

# Reduction engine, Givens rotation of the Q rows with its swap log. Its reset is the engine's
# active-high reset, which the reset bench does not drive, so no outputs are listed.
PNR_TOP_lll_qrot := tgl_lll_qrot
PNR_PARAMS_lll_qrot :=
PNR_UTIL_lll_qrot := 40
PNR_MACROS_lll_qrot :=
PNR_RESET_OUTPUTS_lll_qrot :=

# Reduction engine, Q rows
PNR_TOP_lll_qstore := tgl_lll_qstore
PNR_PARAMS_lll_qstore :=
PNR_UTIL_lll_qstore := 40
PNR_MACROS_lll_qstore :=
PNR_RESET_OUTPUTS_lll_qstore :=

# Channel ingress without its row buffers
PNR_TOP_ingress_ch := tgl_ingress_ch
PNR_PARAMS_ingress_ch := SEQ_W=10
PNR_UTIL_ingress_ch := 40
PNR_MACROS_ingress_ch :=
PNR_RESET_OUTPUTS_ingress_ch := s_ch_tready matrix_in early_last late_last

# Row buffers of channel ingress
PNR_TOP_ingress_ch_rows := tgl_ingress_ch_rows
PNR_PARAMS_ingress_ch_rows :=
PNR_UTIL_ingress_ch_rows := 40
PNR_MACROS_ingress_ch_rows :=
PNR_RESET_OUTPUTS_ingress_ch_rows :=

# RE ingress with its rescore handover and RE queue
PNR_TOP_ingress_re := tgl_ingress_re
PNR_PARAMS_ingress_re := SEQ_W=10 RE_CREDITS_P=64 FIFO_DEPTH=2 ITER_EN=1
PNR_UTIL_ingress_re := 40
PNR_MACROS_ingress_re :=
PNR_RESET_OUTPUTS_ingress_re := s_re_tready re_in early_last late_last

# A priori ingress with its request and response queues
PNR_TOP_ingress_apr := tgl_ingress_apr
PNR_PARAMS_ingress_apr := REQ_DEPTH=4
PNR_UTIL_ingress_apr := 40
PNR_MACROS_ingress_apr :=
PNR_RESET_OUTPUTS_ingress_apr := s_apr_tready early_last late_last waiting

# Job table, whose memory is a macro
PNR_TOP_job_table := tgl_job_table
PNR_PARAMS_job_table := DEPTH=512 CLIENTS=3 AHEAD=2
PNR_UTIL_job_table := 40
PNR_MACROS_job_table := fakeram7_256x34
PNR_RESET_OUTPUTS_job_table := full empty

# Context write side, both banks of 273 PRBs
PNR_TOP_ctx_write := tgl_ctx_write
PNR_PARAMS_ctx_write := NUM_PRB=273 CTX_W=10 ROT_AW=14 XFORM_AW=13 LLR_REC_W=76 LR_EN=1 TREE_AHEAD=3
PNR_UTIL_ctx_write := 40
PNR_MACROS_ctx_write :=
PNR_RESET_OUTPUTS_ctx_write := rot_we tree_we xform_we llr_we ready_set

# Common FIFO at the size of the candidate window's job queue
PNR_TOP_fifo_job := tgl_fifo
PNR_PARAMS_fifo_job := WIDTH=67 DEPTH=4
PNR_UTIL_fifo_job := 40
PNR_MACROS_fifo_job :=
PNR_RESET_OUTPUTS_fifo_job := valid room count

# Common FIFO at the size of the candidate window's entry queue
PNR_TOP_fifo_entry := tgl_fifo
PNR_PARAMS_fifo_entry := WIDTH=825 DEPTH=4
PNR_UTIL_fifo_entry := 40
PNR_MACROS_fifo_entry :=
PNR_RESET_OUTPUTS_fifo_entry := valid room count

# Common FIFO at the size of the candidate window's side field queue
PNR_TOP_fifo_side := tgl_fifo
PNR_PARAMS_fifo_side := WIDTH=103 DEPTH=12
PNR_UTIL_fifo_side := 40
PNR_MACROS_fifo_side :=
PNR_RESET_OUTPUTS_fifo_side := valid room count

# Common FIFO at the size of the candidate window's LLR output queue
PNR_TOP_fifo_llr := tgl_fifo
PNR_PARAMS_fifo_llr := WIDTH=512 DEPTH=12
PNR_UTIL_fifo_llr := 40
PNR_MACROS_fifo_llr :=
PNR_RESET_OUTPUTS_fifo_llr := valid room count
