# UNITS
# Each unit is laid out on its own, with the same configuration and constraint file. A row gives the
# top module, its parameters, the core utilization in percent, the macros that the unit holds and the
# control outputs that must be known once its synthesized netlist leaves reset (none: not simulated).
# The reset bench asserts rst_n alone unless the row names the resets with their asserted level
# (PNR_RESET_PORTS_unit, NAME=LEVEL ...). The datapath reset of the stream and context units stays low,
# as it does while rst_n is asserted in the design.
# A row may also list the rows that it holds as blocks and a script that places them.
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
PNR_RESET_OUTPUTS_bounds := prep_in.ready prep_out.valid

# Registers with the job table, whose memory is a macro
PNR_TOP_regs := tgl_regs
PNR_PARAMS_regs :=
PNR_UTIL_regs := 40
PNR_MACROS_regs := fakeram7_256x34
PNR_RESET_OUTPUTS_regs := s_axil_awready s_axil_wready s_axil_bvalid s_axil_arready s_axil_rvalid irq

# Context read scheduler
PNR_TOP_ctx_sched := tgl_ctx_sched
PNR_PARAMS_ctx_sched :=
PNR_UTIL_ctx_sched := 40
PNR_MACROS_ctx_sched :=
PNR_RESET_OUTPUTS_ctx_sched := rot_read tree_read tree_busy_ahead llr_read xform_read

# Shift-and-add inverse square root of the reduction, with the engine's active-high reset
PNR_TOP_invsqrt := tgl_invsqrt
PNR_PARAMS_invsqrt :=
PNR_UTIL_invsqrt := 40
PNR_MACROS_invsqrt :=
PNR_RESET_PORTS_invsqrt := reset=1
PNR_RESET_OUTPUTS_invsqrt := out_valid
PNR_RESET_WHEN_invsqrt := out_valid=out_value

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

# DATAPATH UNITS
# The rotation, the LLR unit, the back-transform and the inner tree stages are cut along copies of one
# structure, and every word keeps its shipped width. The rotation keeps one of its four row datapaths
# and four rows of Q, so a result still takes four issue cycles. The LLR unit keeps two of its eight
# layers, once without reduction and with the store path, and once with reduction and its 20-bit
# amplitudes, where the back-transform shrinks to four rows and four columns of T. The back-transform
# on its own keeps four rows of T with all sixteen columns and both candidates.
# The tree stage keeps two of its eight parent lists per bank, with all eight children and every
# lower center of its level, and its merge shrinks to two heads. The leaf stage holds the full merge
# and the root stage every child and lower center at level 15. Levels 1 and 2 update no centers
# after the selection, and level 1 has no level two below it, so they are laid out apart from level 7.
# The tree search keeps one stage per lane, a root at level 0, around its list collection and rejoin.
# Only the level 0 integer of each candidate is then live, and the other fifteen are its copies.
PNR_UNITS += rot_lane llr llr_lr llr_back kbest_mid kbest_l1 kbest_l2 kbest_lanes

# Rotation, one row datapath and four rows of Q
PNR_TOP_rot_lane := tgl_rot
PNR_PARAMS_rot_lane := ROWS=4 ROWS_PER_GROUP=1
PNR_UTIL_rot_lane := 40
PNR_MACROS_rot_lane :=
PNR_RESET_OUTPUTS_rot_lane :=

# LLRs and the candidate list of a store job, two layers, candidates taken without reduction
PNR_TOP_llr := tgl_llr
PNR_PARAMS_llr := LR_EN=0 LAYERS=2
PNR_UTIL_llr := 40
PNR_MACROS_llr :=
PNR_RESET_OUTPUTS_llr := res.valid rel.valid store.valid

# LLRs of two layers after the back-transform, without the store path
PNR_TOP_llr_lr := tgl_llr
PNR_PARAMS_llr_lr := LAYERS=2 ITER_EN=0
PNR_UTIL_llr_lr := 40
PNR_MACROS_llr_lr :=
PNR_RESET_OUTPUTS_llr_lr := res.valid rel.valid

# Back-transform, four rows of T for both candidates
PNR_TOP_llr_back := tgl_llr_back
PNR_PARAMS_llr_back := ROWS=4
PNR_UTIL_llr_back := 40
PNR_MACROS_llr_back :=
PNR_RESET_OUTPUTS_llr_back :=

# Tree search, inner stage at level 7 with two parent lists per bank
PNR_TOP_kbest_mid := tgl_kbest_stage
PNR_PARAMS_kbest_mid := LEVEL=7 ROOT=0 PARENTS=2
PNR_UTIL_kbest_mid := 40
PNR_MACROS_kbest_mid :=
PNR_RESET_OUTPUTS_kbest_mid :=

# Tree search, inner stage at level 2 with two parent lists per bank
PNR_TOP_kbest_l2 := tgl_kbest_stage
PNR_PARAMS_kbest_l2 := LEVEL=2 ROOT=0 PARENTS=2
PNR_UTIL_kbest_l2 := 40
PNR_MACROS_kbest_l2 :=
PNR_RESET_OUTPUTS_kbest_l2 :=

# Tree search, inner stage at level 1 with two parent lists per bank
PNR_TOP_kbest_l1 := tgl_kbest_stage
PNR_PARAMS_kbest_l1 := LEVEL=1 ROOT=0 PARENTS=2
PNR_UTIL_kbest_l1 := 40
PNR_MACROS_kbest_l1 :=
PNR_RESET_OUTPUTS_kbest_l1 :=

# Tree search lanes with one root stage each, the list collection and the rejoin. The unit has over
# 5,000 ports, which need a die about 1.2 times as wide as 40 % utilization gives.
PNR_TOP_kbest_lanes := tgl_kbest
PNR_PARAMS_kbest_lanes := LEVELS=1
PNR_UTIL_kbest_lanes := 25
PNR_MACROS_kbest_lanes :=
PNR_RESET_OUTPUTS_kbest_lanes :=

# MACRO UNITS
# Units that hold memory macros. A unit may also list outputs that must be known whenever a valid
# output is high (PNR_RESET_WHEN_unit, VALID=NAME,...).
PNR_UNITS += egress iter ctx

# Egress with its result buffer
PNR_TOP_egress := tgl_egress
PNR_PARAMS_egress := ITER_EN=1
PNR_UTIL_egress := 40
PNR_MACROS_egress := fakeram7_64x256
PNR_RESET_OUTPUTS_egress := m_llr_tvalid ctl.drain_done rescored.ready credit.give job.advance evt.re_out \
  evt.job_done
PNR_RESET_WHEN_egress := m_llr_tvalid=m_llr_tlast,m_llr_tkeep,m_llr_tuser

# Candidate window and rescoring, laid out whole although far above the cell limit, because the pass
# has no size parameter
PNR_TOP_iter := tgl_iter
PNR_PARAMS_iter :=
PNR_UTIL_iter := 40
PNR_MACROS_iter := fakeram7_2048x39
PNR_RESET_OUTPUTS_iter := rsc.ready rsc.done apr.req_valid apr.rsp_ready res.valid
PNR_RESET_WHEN_iter := apr.req_valid=apr.req_bytes,apr.req_last

# Context store with its memories at full width, holding 32 PRBs per bank instead of 273. It stays
# above the cell limit, because the write side and the load registers do not shrink with the PRBs.
PNR_TOP_ctx := tgl_ctx
PNR_PARAMS_ctx := NUM_PRB=32 LR_EN=1
PNR_UTIL_ctx := 40
PNR_MACROS_ctx := fakeram7_256x256 fakeram_256x128
PNR_RESET_OUTPUTS_ctx := prep.ready ch.is_free re.state re.owner rot_ld.valid kb_ld.valid llr_ld.valid rb.ack \
  evt.ctx_ready evt.lll_cap evt.lll_overflow evt.lll_degenerate
PNR_RESET_WHEN_ctx := rot_ld.valid=rot_ld.entry,rot_ld.beat llr_ld.valid=llr_ld.entry,llr_ld.beat rb.ack=rb.data

# CONTROL UNITS
PNR_UNITS += qrd_boundary qrd_unit $(addprefix qrd_unit,1 2 3 4 5 6 7 8 9 10 11) cordic_chain lll_qrot lll_qstore ingress_ch ingress_ch_rows ingress_re ingress_apr job_table ctx_write \
  fifo_job fifo_entry fifo_side fifo_llr

# QR array, boundary cell with its CORDIC chains and gain compensation. It keeps its two gain
# compensations flat, since its flat proof takes minutes and the reset bench still checks out_valid.
# Its direction and negate words reach every internal unit, and at 40 % utilization the parent could
# not bring them over the cell's edge (2,336 nets on 1,943 tracks), so the cell is laid out at 20 %,
# which gives its edge about 1.4 times the length for its 1,797 pins.
PNR_TOP_qrd_boundary := tgl_qrd_boundary
PNR_PARAMS_qrd_boundary :=
PNR_UTIL_qrd_boundary := 20
PNR_MACROS_qrd_boundary :=
PNR_RESET_OUTPUTS_qrd_boundary := out_valid

# A flat unit took 1 to 2 hours to prove, almost all of it in the six gain compensations, so every
# internal unit holds them as blocks of the two parameter sets it uses (gain_comp_addend and
# gain_comp_plain). Its netlist then holds boxes, which the reset bench cannot simulate, so no reset
# outputs are listed. out_valid left reset known in the flat layouts.
qrd_unit_blocks := gain_comp_addend gain_comp_plain

# QR array, internal unit 0 with its CORDIC chains, and its six gain compensations as blocks
PNR_TOP_qrd_unit := tgl_qrd_unit
PNR_PARAMS_qrd_unit := UNIT=0
PNR_UTIL_qrd_unit := 40
PNR_MACROS_qrd_unit :=
PNR_BLOCKS_qrd_unit := $(qrd_unit_blocks)
PNR_RESET_OUTPUTS_qrd_unit :=

# The other internal units differ from unit 0 only in the schedule tables that UNIT selects (slots,
# token taps and the unit that feeds each slot), so each is a module of its own and needs a layout of
# its own to stand as a block of tgl_qrd.

# QR array, internal unit 1
PNR_TOP_qrd_unit1 := tgl_qrd_unit
PNR_PARAMS_qrd_unit1 := UNIT=1
PNR_UTIL_qrd_unit1 := 40
PNR_MACROS_qrd_unit1 :=
PNR_BLOCKS_qrd_unit1 := $(qrd_unit_blocks)
PNR_RESET_OUTPUTS_qrd_unit1 :=

# QR array, internal unit 2
PNR_TOP_qrd_unit2 := tgl_qrd_unit
PNR_PARAMS_qrd_unit2 := UNIT=2
PNR_UTIL_qrd_unit2 := 40
PNR_MACROS_qrd_unit2 :=
PNR_BLOCKS_qrd_unit2 := $(qrd_unit_blocks)
PNR_RESET_OUTPUTS_qrd_unit2 :=

# QR array, internal unit 3
PNR_TOP_qrd_unit3 := tgl_qrd_unit
PNR_PARAMS_qrd_unit3 := UNIT=3
PNR_UTIL_qrd_unit3 := 40
PNR_MACROS_qrd_unit3 :=
PNR_BLOCKS_qrd_unit3 := $(qrd_unit_blocks)
PNR_RESET_OUTPUTS_qrd_unit3 :=

# QR array, internal unit 4
PNR_TOP_qrd_unit4 := tgl_qrd_unit
PNR_PARAMS_qrd_unit4 := UNIT=4
PNR_UTIL_qrd_unit4 := 40
PNR_MACROS_qrd_unit4 :=
PNR_BLOCKS_qrd_unit4 := $(qrd_unit_blocks)
PNR_RESET_OUTPUTS_qrd_unit4 :=

# QR array, internal unit 5
PNR_TOP_qrd_unit5 := tgl_qrd_unit
PNR_PARAMS_qrd_unit5 := UNIT=5
PNR_UTIL_qrd_unit5 := 40
PNR_MACROS_qrd_unit5 :=
PNR_BLOCKS_qrd_unit5 := $(qrd_unit_blocks)
PNR_RESET_OUTPUTS_qrd_unit5 :=

# QR array, internal unit 6
PNR_TOP_qrd_unit6 := tgl_qrd_unit
PNR_PARAMS_qrd_unit6 := UNIT=6
PNR_UTIL_qrd_unit6 := 40
PNR_MACROS_qrd_unit6 :=
PNR_BLOCKS_qrd_unit6 := $(qrd_unit_blocks)
PNR_RESET_OUTPUTS_qrd_unit6 :=

# QR array, internal unit 7
PNR_TOP_qrd_unit7 := tgl_qrd_unit
PNR_PARAMS_qrd_unit7 := UNIT=7
PNR_UTIL_qrd_unit7 := 40
PNR_MACROS_qrd_unit7 :=
PNR_BLOCKS_qrd_unit7 := $(qrd_unit_blocks)
PNR_RESET_OUTPUTS_qrd_unit7 :=

# QR array, internal unit 8
PNR_TOP_qrd_unit8 := tgl_qrd_unit
PNR_PARAMS_qrd_unit8 := UNIT=8
PNR_UTIL_qrd_unit8 := 40
PNR_MACROS_qrd_unit8 :=
PNR_BLOCKS_qrd_unit8 := $(qrd_unit_blocks)
PNR_RESET_OUTPUTS_qrd_unit8 :=

# QR array, internal unit 9
PNR_TOP_qrd_unit9 := tgl_qrd_unit
PNR_PARAMS_qrd_unit9 := UNIT=9
PNR_UTIL_qrd_unit9 := 40
PNR_MACROS_qrd_unit9 :=
PNR_BLOCKS_qrd_unit9 := $(qrd_unit_blocks)
PNR_RESET_OUTPUTS_qrd_unit9 :=

# QR array, internal unit 10
PNR_TOP_qrd_unit10 := tgl_qrd_unit
PNR_PARAMS_qrd_unit10 := UNIT=10
PNR_UTIL_qrd_unit10 := 40
PNR_MACROS_qrd_unit10 :=
PNR_BLOCKS_qrd_unit10 := $(qrd_unit_blocks)
PNR_RESET_OUTPUTS_qrd_unit10 :=

# QR array, internal unit 11
PNR_TOP_qrd_unit11 := tgl_qrd_unit
PNR_PARAMS_qrd_unit11 := UNIT=11
PNR_UTIL_qrd_unit11 := 40
PNR_MACROS_qrd_unit11 :=
PNR_BLOCKS_qrd_unit11 := $(qrd_unit_blocks)
PNR_RESET_OUTPUTS_qrd_unit11 :=

# CORDIC chain with the one-iteration head stage, in vectoring mode
PNR_TOP_cordic_chain := tgl_cordic_chain
PNR_PARAMS_cordic_chain := W=28 FIRST=0 STAGES=7 HEAD=1 VECTORING=1
PNR_UTIL_cordic_chain := 40
PNR_MACROS_cordic_chain :=
PNR_RESET_OUTPUTS_cordic_chain :=

# Reduction engine, Givens rotation of the Q rows with its swap log. The engine's active-high reset
# empties the log and stops the chunk sequence and both valid stages, so log_ready, busy and
# apply_valid are known. The operand row is the last popped log entry, which is not reset.
PNR_TOP_lll_qrot := tgl_lll_qrot
PNR_PARAMS_lll_qrot :=
PNR_UTIL_lll_qrot := 40
PNR_MACROS_lll_qrot :=
PNR_RESET_PORTS_lll_qrot := reset=1
PNR_RESET_OUTPUTS_lll_qrot := log_ready busy apply_valid
PNR_RESET_WHEN_lll_qrot := apply_valid=apply_k,apply_chunk,apply_upper,apply_lower

# Reduction engine, Q rows
PNR_TOP_lll_qstore := tgl_lll_qstore
PNR_PARAMS_lll_qstore :=
PNR_UTIL_lll_qstore := 40
PNR_MACROS_lll_qstore :=
PNR_RESET_OUTPUTS_lll_qstore :=

# Channel ingress without its row buffers
PNR_TOP_ingress_ch := tgl_ingress_ch
PNR_PARAMS_ingress_ch :=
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
PNR_PARAMS_ingress_re := RE_CREDITS_P=64 FIFO_DEPTH=2 ITER_EN=1
PNR_UTIL_ingress_re := 40
PNR_MACROS_ingress_re :=
PNR_RESET_OUTPUTS_ingress_re := s_re_tready re_in early_last late_last

# A priori ingress with its request and response queues
PNR_TOP_ingress_apr := tgl_ingress_apr
PNR_PARAMS_ingress_apr := REQ_DEPTH=4
PNR_UTIL_ingress_apr := 40
PNR_MACROS_ingress_apr :=
PNR_RESET_OUTPUTS_ingress_apr := s_apr_tready early_last late_last waiting job_end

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
PNR_RESET_OUTPUTS_ctx_write := rot_we tree_we xform_we tinv_we llr_we ready_set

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

# REDUCTION UNITS
# The swap loop and the final size reduction are laid out whole at their shipped size, above the cell
# limit. Their words are the reduction's matrix and vector types of the full dimension, which the
# package fixes for every unit of the reduction, so there is no size parameter to shrink them by. Like
# the Givens rotation, both take the engine's active-high reset, which the reset bench asserts. Their
# matrix ports set the die rather than their cells. As blocks they keep M4 and M5, where a pin can
# take every track of an edge (PNR_PIN_TRACKS), about 21 pins per um. With 16-bit T and mu the loop
# has 16,581 ports on 17,779 um2 of cells after synthesis, and 11 % utilization leaves about half of
# the places on its edges free, as its 8-bit layout had.
PNR_UNITS += lll_loop lll_final

# Reduction engine, speculative swap loop with its swap pipeline. The reset clears the loop state,
# the status, the error mark and every valid of the size reduction, swap and reciprocal pipelines, so
# done, clean, status, mark_error and the four write and log strobes are known. Their words are held
# from the last use.
PNR_TOP_lll_loop := tgl_lll_loop
PNR_PARAMS_lll_loop :=
PNR_UTIL_lll_loop := 11
PNR_MACROS_lll_loop :=
PNR_RESET_PORTS_lll_loop := reset=1
PNR_RESET_OUTPUTS_lll_loop := done clean status mark_error reduce_we swap_we recip_we log_valid
PNR_RESET_WHEN_lll_loop := reduce_we=reduce_k,reduce_r_col,reduce_t_col,reduce_tinv_row \
  swap_we=swap_k,swap_r_left,swap_r_right,swap_r_upper,swap_r_lower,swap_t_left,swap_t_right,swap_tinv_upper,swap_tinv_lower,swap_d_upper,swap_d_lower \
  recip_we=recip_k,recip_upper,recip_lower log_valid=log_k,log_cg,log_sg
# Its pin script follows an earlier floorplan of the engine (syn/pnr/lll_engine_plan.tcl), each edge
# facing the array that drives it, at a spacing of one track so that every group keeps some slack.
# The engine now holds the loop inside its core (lll_core), so no row holds this one. It is kept as a
# unit of its own because it times the loop alone, apart from the arrays and their multiplexers.
PNR_PINS_lll_loop := syn/pnr/lll_loop_pins.tcl
PNR_PIN_TRACKS_lll_loop := 1
# Hold repair before routing left one input path from r 4 ps short at WC, so timing is repaired
# again on the extracted routes, with a margin of 5 ps.
PNR_ROUTED_HOLD_MARGIN_lll_loop := 5

# Final size reduction shared by both engines. The reset idles both engines with their flags clear
# and empties the pipeline, so done, overflow, degenerate and group_we are known.
PNR_TOP_lll_final := tgl_lll_final
PNR_PARAMS_lll_final :=
# Its 35,354 pins at every track of M4 and M5 need a die perimeter of about 1,700 um, which 18 %
# utilization gives.
PNR_UTIL_lll_final := 18
PNR_MACROS_lll_final :=
PNR_RESET_PORTS_lll_final := reset=1
PNR_RESET_OUTPUTS_lll_final := done overflow degenerate group_we
PNR_RESET_WHEN_lll_final := group_we=group_j,group_r,group_t,group_tinv_row
PNR_PIN_TRACKS_lll_final := 1
# Two free sites are kept beside every cell, because the port buffers stand at their pins, and packed
# there they left DRC violations on M2 and M4 under the north edge after detailed routing.
PNR_PAD_SITES_lll_final := 2
# Hold repair before routing left one output 1.45 ps short at BC even with a 20 ps margin, so timing
# is repaired again on the extracted routes, with a margin of 5 ps.
PNR_HOLD_MARGIN_lll_final := 20
PNR_ROUTED_HOLD_MARGIN_lll_final := 5
# Its own registers time its ports at each corner, as for the core. The 8-bit unit of dee9189 laid out
# so had 254,227 cells instead of 311,669 and met hold by 57.5 ps at WC and 24.3 ps at BC.
PNR_CORNER_PORTS_lll_final := 1

# Stream inputs with their own glue (drain gating and the count of ended rescore jobs) around
# the four sides, which have rows of their own. The glue has no module of its own, so the unit is laid
# out whole at its shipped size, above the cell limit.
PNR_UNITS += ingress

# Stream inputs, both banks of 273 PRBs, with the a priori port
PNR_TOP_ingress := tgl_ingress
PNR_PARAMS_ingress := NUM_PRB_P=273 RE_CREDITS_P=64 ITER_EN=1
PNR_UTIL_ingress := 40
PNR_MACROS_ingress :=
PNR_RESET_OUTPUTS_ingress := s_re_tready s_ch_tready s_apr_tready re.valid mat.valid

# Core of the reduction engine, the R, T and inverse T arrays, reciprocals and displacement with their
# load, write-back and unload multiplexer, and the swap loop, all flat. The reset clears the loop, so
# done, clean, status, mark_error and the log strobe are known. Its 23,644 ports set the die as for
# the final size reduction, so it keeps M4 and M5 for its pins at every track, and 14 % utilization
# leaves the edges the share of free places that its 8-bit layout had at 20 %.
# The pin placer puts each pin beside the flops it reaches, and the engine's ports then face those
# pins.
PNR_UNITS += lll_core

PNR_TOP_lll_core := tgl_lll_core
PNR_PARAMS_lll_core :=
PNR_UTIL_lll_core := 14
PNR_MACROS_lll_core :=
PNR_RESET_PORTS_lll_core := reset=1
PNR_RESET_OUTPUTS_lll_core := done clean status mark_error log_valid
PNR_RESET_WHEN_lll_core := log_valid=log_k,log_cg,log_sg
PNR_PIN_TRACKS_lll_core := 1
PNR_HOLD_MARGIN_lll_core := 20
PNR_ROUTED_HOLD_MARGIN_lll_core := 5
# Against the virtual clock, whose one latency spans the trees of both corners, about 18,000 ends at
# the ports miss hold before repair. At the platform's density of 0.6 their hold buffers filled the
# rows under the pins, and the repair after routing found no room for the last ones, so the cells are
# spread at 0.35.
PNR_DENSITY_lll_core := 0.35
# The core's own registers time its ports at each corner (PNR_CORNER_PORTS_unit), because the virtual
# clock launched the inputs at the soonest arrival of BC and captured the outputs at the latest of WC.
# After the clock tree that left 237,554 ps of hold short at WC behind 42,354 hold buffers, and none per
# corner.
PNR_CORNER_PORTS_lll_core := 1

# HIERARCHICAL UNITS
# The reduction engine is laid out with its core, Givens rotation and Q store as blocks (PNR_BLOCKS_unit),
# since the engine whole is well over 300,000 cells and its proof would not finish. Its netlist holds
# the blocks as boxes, which the reset bench cannot simulate, so no outputs are listed.
PNR_UNITS += lll_engine

# Reduction engine, control, header register and output register around its core, Givens rotation and
# Q rows as blocks (PNR_PLACEMENT_unit). The core sits in the middle of the die, so that its pins on
# every edge face a die edge across a channel of the same width, and the two small blocks take the
# south-east corner, out of the core's shadow. With the core in the north-west corner the 16-bit core's
# pins had to spread along the die edges inside channels of 80 um and 110 um, and global routing
# stopped with the worst overflow at the core's corners. At 24 % utilization the 16-bit engine has a
# die about 960 um square, with channels of about 256 um. A ring of 10 um around each block stays free
# of cells for the nets that reach its pins.
# The engine's matrix ports set the die edge, so its pins are placed at every track.
PNR_TOP_lll_engine := tgl_lll_engine
PNR_PARAMS_lll_engine :=
PNR_UTIL_lll_engine := 24
PNR_HALO_lll_engine := 10 10
PNR_MACROS_lll_engine :=
PNR_BLOCKS_lll_engine := lll_core lll_qrot lll_qstore
PNR_PLACEMENT_lll_engine := syn/pnr/lll_engine_blocks.tcl
PNR_PIN_TRACKS_lll_engine := 1
PNR_RESET_OUTPUTS_lll_engine :=
# Under the virtual clock the inputs from the final size reduction launched at the soonest arrival of
# BC, 297 ps before the core's model accepts them at WC, while setup left them 102 ps, so no padding
# fitted. The engine's own registers time its ports at each corner instead.
PNR_CORNER_PORTS_lll_engine := 1
# The routes can leave hold at the core's pins a few ps short at BC, so timing is repaired again on the
# extracted routes, with a margin of 5 ps.
PNR_ROUTED_HOLD_MARGIN_lll_engine := 5

# The dispatch of the reduction holds both engines and the final size reduction as blocks, so the port
# delays that the final size reduction assumes are timed against the engines in one layout.
PNR_UNITS += lll

# Reduction dispatch, engine turns and output register. The blocks sit side by side (PNR_PLACEMENT_unit),
# so the core must be wider than two engines and the final size reduction together, which 30 %
# utilization gives for engines about 720 um square. A ring of 10 um around each block stays free of
# cells for the nets that reach the pins on its edges.
PNR_TOP_lll := tgl_lll
PNR_PARAMS_lll :=
PNR_UTIL_lll := 30
PNR_HALO_lll := 10 10
PNR_MACROS_lll :=
PNR_BLOCKS_lll := lll_engine lll_final
PNR_PLACEMENT_lll := syn/pnr/lll_blocks.tcl
PNR_RESET_OUTPUTS_lll :=
# The timing repair after the clock tree took all 23 GB of the machine within a minute in two runs, so
# the row skips the repairs after the clock tree and global routing. It then stops in global routing
# (doc/design.rst, Reduction dispatch).
PNR_SKIP_REPAIR_lll := 1

# The gain compensations of the QR array are laid out as blocks of its internal units, one row per
# parameter set. Every parameter that the units set is listed, so that each box of a unit matches its
# row. The boundary cell uses the same two sets and keeps them flat.
PNR_UNITS += gain_comp_addend gain_comp_plain

# CORDIC gain compensation with the addend folded in, as for the first rotation of an internal unit
PNR_TOP_gain_comp_addend := tgl_gain_comp
PNR_PARAMS_gain_comp_addend := W=28 ITER=15 FOLD_ITER=1 ADDEND=1
PNR_UTIL_gain_comp_addend := 40
PNR_MACROS_gain_comp_addend :=
PNR_RESET_OUTPUTS_gain_comp_addend :=

# CORDIC gain compensation without an addend, as for the state and x words of an internal unit
PNR_TOP_gain_comp_plain := tgl_gain_comp
PNR_PARAMS_gain_comp_plain := W=28 ITER=15 FOLD_ITER=1 ADDEND=0
PNR_UTIL_gain_comp_plain := 40
PNR_MACROS_gain_comp_plain :=
PNR_RESET_OUTPUTS_gain_comp_plain :=

# The QR array is laid out on its boundary cell, its twelve internal units and its reciprocal as
# blocks, three levels deep, so tgl_qrd keeps M7 alone over the units.
PNR_UNITS += qrd

# QR array, row accept, array input, tokens and output buffer around its blocks. Each unit has about
# 3,200 pins, most of them words that reach every unit (the row words, the outputs of every unit and
# the tokens), and these run in the channels and on M7 alone over the blocks, so the die is given more
# room between the blocks than 40 % utilization leaves. A ring of 8 um around each block stays free
# of cells, so that the nets that cross a block's edge keep its tracks. The blocks are placed on a
# grid by a script, with unit 0, the boundary cell and the own logic in the middle, since their words
# reach every unit. At 30 % utilization the macro placer spread them over a die of 714 um, and the
# reset and the unit outputs missed setup across it. At 35 % the grid left channels of 45 um, and
# global routing failed where the context port left through one of them. At 32 % it converged, and
# the repair after it buffered so many nets into the units that the routing of the rest failed. With
# each unit wired only to the words its schedule reads, 30 % routed.
PNR_TOP_qrd := tgl_qrd
PNR_PARAMS_qrd :=
PNR_UTIL_qrd := 30
PNR_HALO_qrd := 8 8
PNR_PLACEMENT_qrd := syn/pnr/qrd_blocks.tcl
PNR_MACROS_qrd :=
PNR_BLOCKS_qrd := qrd_boundary qrd_unit $(addprefix qrd_unit,1 2 3 4 5 6 7 8 9 10 11) nr_recip
PNR_RESET_OUTPUTS_qrd :=

# ORDER
# make starts the rows in list order, so a parallel pass ends soonest when the longest layouts and the
# blocks of the two deepest parents start first. A PNR_UNITS given on the command line keeps its order.
pnr_first := lll_loop lll_final lll_qstore lll_qrot iter ctx gain_comp_addend gain_comp_plain qrd_boundary nr_recip
PNR_UNITS := $(foreach unit,$(pnr_first),$(filter $(unit),$(PNR_UNITS))) $(filter-out $(pnr_first),$(PNR_UNITS))
