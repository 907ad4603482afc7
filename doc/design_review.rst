Design review
=============

The plan was reviewed before design work, apart from its writing and from the requirements and the plan alone. The review worked concrete cases through the plan, recomputed its budgets and reported only faults it could show with a failing case. A second review of the plan and the requirements followed later. The table keeps each finding, what was done about it and the test or run that would fail on the old plan. Tests are named as ``make test`` runs them: ``top_BUILD_NAME`` for a top-level test on the build full, nolr or noiter, and ``unit_NAME`` for a unit test. A top-level test named alone with its builds runs as ``top_BUILD_NAME`` on each of them, and other make targets are named as such. A top-level test checked bit-exact compares every m_llr beat with the model, TKEEP, TLAST and TUSER included.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - DR1
     - Job A on bank 0 PRBs 0 to 9, then job C on the same bank and PRBs (or A, a one-PRB job B on bank 1, then C). C's first REs find A's READY contexts and are detected with A's channel, and A's release frees contexts under C's REs.
     - serious
     - Every context records the job slot that owns it. An RE run is admitted only on a READY context owned by its own job, and a release frees only the job's own contexts.
     - ``bank_reuse`` (A then C) and ``bank_reuse_short`` (A, B, then C) on every build, and ``top_full_bank_reuse_short_backpressure``, checked bit-exact. C has another channel and layer count than A, so an RE of C detected on A's context differs from the model. These cases cannot show a release that frees another job's contexts, because C claims nothing before A's release. ``bank_reuse_disjoint`` on every build does: job B on other PRBs of A's bank has claimed contexts when A's release comes, and its REs cannot finish if the release frees them. In every test the ingress checker asserts that a run is admitted only on a READY context owned by its own job, and the context store checker that a context is claimed only when FREE and freed only by its owner.
   * - DR2
     - A tree stage that computes the center, rounding, residual, square and metric after its last parent arrives takes 14 cycles, so the tree alone needs about 228 cycles against 224 end to end.
     - serious
     - Paths carry normalized SIC centers, the store holds diagonal-normalized rows and R_ii^2, and every expanded child precomputes what its own children need. A stage is 7 plus at most 4 cycles and the RE path is budgeted at 209.
     - Per-stage latency assertion in the tree checker, ``unit_kbest``, and ``latency_resident`` on every build, which fails if any RE takes more than 224 cycles.
   * - DR3
     - Dense packing at one layer QPSK puts 16 REs in one beat, so the first waits 60 cycles. At 8 layers 64-QAM a pause on s_re holds an RE's last beat without limit.
     - serious
     - Every RE starts on a beat, with one or two beats and TKEEP marking its bytes. The port runs at most half full and no RE waits for another.
     - ``packing_gaps`` on every build: one layer QPSK and 8 layers 64-QAM with gaps on s_re, checked bit-exact, and the test fails if any RE takes more than 224 cycles.
   * - DR4
     - A detect-and-store job, then jobs that reuse its bank, then its rescore. The permutation lived only in the freed context, so egress un-permutes with another job's permutation.
     - serious
     - The candidate window stores each RE's permutation, and rescoring maps the a priori LLRs into detection order with it.
     - ``top_full_iter_dr4`` and ``top_nolr_iter_dr4``: a store job whose 24 REs all have a permuted layer order (the model counts them), jobs with other channels that reuse both banks, then the rescore, checked bit-exact.
   * - DR5
     - s_re loses one beat of job A, so A's TLAST comes early. Framing by count takes job B's first beat into A, and every later job is shifted. The same happens on s_ch. A soft reset during a presented m_llr beat drops TVALID without a handshake.
     - serious
     - Framing recovers at every TLAST. An early TLAST pads the missing REs as erasures and a late one drops the extra beats, with errors in status and TUSER. A soft reset holds a presented beat and closes an open packet before the datapath resets.
     - ``re_early_last``, ``re_early_last_split``, ``re_late_last``, ``ch_early_last`` and ``ch_late_last`` on every build, each followed by a clean job checked bit-exact. On s_apr, ``iter_apr_early_last`` and ``iter_apr_late_last`` on the full and nolr builds, where two rescore jobs with an early or a late TLAST are followed by two clean rescore jobs, checked bit-exact. ``soft_reset_hold`` on every build, where the port checker requires the held beat to stay valid until it is taken and the scoreboard checks the closing beat.
   * - DR6
     - At a noise variance of zero with two equal columns, the Lovasz test swaps with rho^2 near zero and the saturated 1/rho wipes two rows of R and Q.
     - serious
     - A swap whose rho^2 is below the inverse square root's range is not done, and the reduction ends with a degenerate status.
     - ``unit_lll`` (equal columns at sigma^2 = 0 end DEGENERATE, and the reduction monitor finds no row of R or Q that it wiped), ``top_full_lll_degenerate`` and ``top_noiter_lll_degenerate`` with the same monitor, R against Q^T Hbar T on every context and DEGENERATE read from ERROR, and the model tests of the case.
   * - DR7
     - The stored metric times a saturated 1/sigma^2 is the same maximum for every candidate, so a rescore with zero a priori LLRs gives 0 where the first pass gave the clamp.
     - minor
     - The window stores each candidate's metric minus the RE's best metric, and rescoring scales it with an exact product.
     - ``top_full_iter_dr7`` and ``top_nolr_iter_dr7``: all-zero a priori LLRs, also at sigma^2 = 0, checked bit-exact. The model's rescore output of the case equals its store job's LLRs, clamps included, and the model test ``test_zero_apriori_equals_first_pass`` requires this.
   * - DR8
     - Store S1, rescore R1, store S2, where the decoder needs S2's LLRs before it returns R1's a priori LLRs. The store interlock blocks S2 and nothing moves.
     - minor
     - The interlock applies only to overlapping window ranges, the host rule is in the specification, and STATUS shows which stream the oldest job waits on. s_re takes no RE of a store job that overlaps the window range of the waiting rescore job, nor of any job after it, until the rescore job has read its entries, so the host must not wait for those REs.
     - ``top_full_iter_dr8`` and ``top_nolr_iter_dr8``: store S1, rescore R1, store S2 on another window range, with the decoder model holding R1's a priori LLRs until s_re has taken every beat of S2 and the first beat of the detect job after it. It completes, checked bit-exact.
   * - DR9
     - A rejoin that emits one candidate per cycle adds 4 cycles per RE at K = 8, so the lanes back up.
     - minor
     - The rejoin emits one list every 4 cycles and the LLR unit takes two candidates per cycle.
     - ``top_full_throughput_full``, ``top_nolr_throughput`` and ``top_noiter_throughput``, which fail below 91.7 M RE/s.
   * - DR10
     - With 25 CORDIC engines the QR takes one row per 21 cycles, and the array needs 450 to 510 cycles against its 440.
     - minor
     - About 32 engines, one row every 16 cycles, direction bits passed stage by stage, and a QR budget of 400 cycles. The design later took 38 engines at one row every 15 cycles, because 16 cycles gave about 409 cycles of latency under the pipelining rule, and the real-form output raised the budget to 417 cycles (design note, QR array).
     - Interval and latency assertions of ``unit_qrd``.
   * - DR11
     - A 256-bit Q port is read 33 of every 48 cycles by the rotation unit, so a context write takes 99 to 132 cycles.
     - minor
     - The rotation field memory is 512 bits wide. It first held Q1^H as complex words, 9 beats per run of 48 cycles. With the real-form contexts a run reads 18 words from two banks by word parity, so a context write waits at most one cycle for a load (design note, Context store write stalls).
     - The write-hold assertions of the context store checker in every top-level test (a per-beat limit and 32 cycles per context), and ``top_full_prep_loaded``, where every context is prepared while detection loads the other bank and is held to 1,024 cycles.
   * - DR12
     - Consumer caches loaded at admission need 6 entries for the LLR unit, or admission slips to 88.5 M RE/s.
     - minor
     - Loads are triggered just in time along the pipe, with two entries per consumer.
     - ``top_full_throughput_full`` and the load-window assertions of the rotation, tree and LLR checkers.
   * - DR13
     - With a saturated reciprocal, a start window of round(c) plus or minus one misses the true minimizer.
     - minor
     - Superseded by DR2. The metric is defined on the normalized center, so the enumeration order is exact for any center.
     - K-smallest survivor assertion of the tree checker, ``unit_kbest``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - SR1
     - The extended channel adds sigma^2 times the squared norm of s to every candidate metric. At one layer, one port, h = 1 and 16-QAM with the I sample midway between two levels, the max-log LLR of b2 is 0, but the plan gives +0.8.
     - serious
     - The LLR unit subtracts the regularization term from each candidate metric before the minima (numerics note, LLR step 3).
     - ``llr_bias`` on every build, checked bit-exact, and the model test of the midway case (``dv/model/tests/test_llr_bias.py``).
   * - SR2
     - A source presents job A's last s_re beat with TREADY low when the host starts a soft reset. The stale beat is taken as job B's first beat, and every later job is one packet behind.
     - serious
     - After the soft reset the inputs accept and drop every beat, and pushes are rejected, until the host writes CTRL.RESTART.
     - ``flush_restart`` on every build: s_re holds a beat that is not taken and s_ch still has beats when the soft reset starts. No input may take a beat before flushing, and the jobs after the restart are checked bit-exact.
   * - SR3
     - With a 16-entry job table, 30 one-PRB jobs ahead of a 243-PRB job keep its contexts from being prepared early, and the RE path idles for most of each occasion.
     - serious
     - The job table holds 512 jobs in a RAM, with a read-ahead window for each client, and the slot identifier is 9 bits wide.
     - ``unit_regs`` and ``regs`` on every build fill the table with 512 jobs and require TABLE_FULL on the next push. ``read_ahead`` on every build pushes 30 one-PRB jobs and a job of 8 PRBs, holds s_re after the first RE, and requires every context of the last job to be READY while STATUS shows the first job waiting on s_re, so all 31 jobs are still in the table. The output is checked bit-exact.
   * - SR4
     - With the last parent at cycle 7, the serial path from center update to metric takes 6 cycles where 4 are budgeted, so the tree takes 195 cycles and the RE path 239.
     - serious
     - Each parent carries what its children need, so only the compare and select loop and the last adds remain after the last parent.
     - Per-stage latency assertion of the tree checker, and ``latency_resident`` on every build, which fails if any RE takes more than 224 cycles.
   * - SR5
     - A store job truncated by an early TLAST leaves the window entries of its erased REs from an older transport block, and a later rescore outputs confident LLRs from them.
     - serious
     - An erased RE of a store job writes an erasure mark, and a rescore outputs LLR 0 with the error flag for it.
     - ``top_full_iter_truncated_store`` and ``top_nolr_iter_truncated_store``: the erased REs of a store job cut by an early TLAST come out of the rescore as LLR 0 with the error flag.

Review of the reduction and the iterative pass
----------------------------------------------

The specification of lattice reduction, the bounds, the real-form contexts, the candidate window and rescoring was reviewed before those units were finished, apart from its writing and from the requirements, the plan and the specification alone. The review transcribed the numerics into a separate script and a cycle model of the ordering rules to work the cases.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - RV1
     - A 16-swap channel at the cap of 16 (about half of random 8 x 8 channels reach the cap) needs at least 584 cycles of reduction on the plan's stage counts, so ingress, QR, reduction and the context write come to about 1,064 cycles against 1,024.
     - serious
     - The loop speculates past iterations that keep their pair, the inverse square root takes two steps a stage with both outcomes of the second computed ahead, Q is rotated off the loop from a swap log, the loop starts at RCOL 15, and the final size reduction runs every column of a group in parallel. A pass takes a new reciprocal straight from the Newton-Raphson output, and an overflowing final group costs no slot. The reduction is bounded at 546 cycles by a formula over its events, and the whole chain at 1,024 cycles with the context store's write holds and the register stages of the QR array (doc/design.rst).
     - ``unit_lll`` (the latency of every timed context equals the formula, the bound against its budget), the write-hold assertions of ``tgl_ctx_check`` in every top-level test, ``prep_paced`` on every build (cap-heavy channels at one matrix per 336 cycles, every context held to 1,024 cycles), and ``make throughput-carrier``, which is not part of ``make test``.
   * - RV2
     - A zero channel column at sigma^2 = 0 leaves zero diagonals with nonzero entries above them and no flag, so the size condition fails silently. With two equal columns, the final size reduction stopped at the first group that overflowed and left the well-conditioned groups below it unreduced.
     - serious
     - A zero R[j][j] with a nonzero R[j][k] sets DEGENERATE. A group of the final size reduction that overflows is dropped and the lower groups still run.
     - ``unit_lll`` (vectors with zero columns and equal columns at sigma^2 = 0, size condition checked unless flagged), the model tests of both cases, ``top_full_lll_zero_column`` and ``top_noiter_lll_zero_column`` (zero columns at sigma^2 = 0 in 3, 4 and 8 layers, DEGENERATE read from ERROR, the reduction monitor on every context) and ``lll_degenerate`` on the same builds.
   * - RV3
     - The swap rotation saturated R silently. A channel inside the input format (largest entry 15.3, 16 ports, DFT-like columns) gives -38038 in R, saturated to -32768, and R against Q^T Hbar T is off by 4.85 against 0.25 with a clean status.
     - serious
     - A swap whose rotation would saturate an R or displacement entry is not made, and the reduction ends with OVERFLOW.
     - The model test ``test_swap_that_saturates_is_not_made``, the overflow contexts of ``unit_lll`` checked bit-exact, and ``top_full_lll_swap_saturates`` and ``top_noiter_lll_swap_saturates``: four DFT-like channels on 16 ports whose next swap would saturate (the model test ``test_swap_saturation_case`` shows it for each), OVERFLOW read from ERROR, checked bit-exact.
   * - RV4
     - Output leaves in job order and only 64 detected REs can wait behind a rescore job. If the a priori LLRs of a rescore job wait for more REs of later jobs, or for their output, nothing moves.
     - serious
     - Host rule in the interface specification: a rescore job's a priori LLRs must not wait for more than the first 64 REs of later jobs, or for any of their output. A store job held by the window interlock takes no s_re beats.
     - ``iter_dr8``, ``iter_apr_held_credits`` and ``iter_apr_held_limit`` on the full and nolr builds wait within the rule and complete, checked bit-exact. ``iter_apr_held_limit`` holds the a priori LLRs until s_re has taken exactly 64 REs of the jobs pushed after the rescore job, the limit of the rule. In ``iter_apr_held_credits`` the decoder model holds a rescore job's a priori LLRs until s_re has taken the 60 REs of the detect job behind it and the first beat of the next, then decodes for 400 cycles, and the test requires s_re to be stalled with every credit taken when the decoding time ends. A host that breaks the rule hangs by design, which no test runs.
   * - RV5
     - A store job whose matrix had a framing error outputs its REs with the error flag, but its window entries carried no error, so the rescore output them clean.
     - serious
     - Each window entry carries an error mark, and a rescore of a marked entry sets the error flag.
     - ``top_full_iter_ch_error`` and ``top_nolr_iter_ch_error``: two store jobs with an early and a late TLAST on one matrix each, whose rescores must flag exactly the REs of that PRB (24 of 72 and 12 of 24), checked bit-exact.
   * - RV6
     - A rescore of window entries that no store job wrote since reset reads an undefined layer count, modulation and K, so the beats per RE are undefined, and a soft reset in mid-store leaves old lists next to new ones.
     - minor
     - Every entry has a valid bit cleared by both resets. The rescore job's own layer count and modulation frame its s_apr beats and its output, and an entry that is not valid or was written with another layer count or modulation is output as an erasure.
     - ``top_full_iter_unwritten`` and ``top_nolr_iter_unwritten`` (never-written entries, a modulation mismatch, and entries rescored after a soft reset), and ``iter_soft_reset_store`` and ``iter_hard_reset_store`` on the same builds (rescores after a reset in mid-store, which read erasures), checked bit-exact.
   * - RV7
     - The interface specification stated 1,024 cycles and one matrix per 336 cycles for any swap cap. At a cap of 255 one channel takes 85 swaps.
     - minor
     - Both figures are stated at the default swap cap of 16, as in the requirements.
     - Specification text. ``top_full_lll_cap`` and ``top_noiter_lll_cap`` run a cap of 255 with its latency reported but not held to the limit.
   * - RV8
     - Window addressing was defined modulo 2,048, but validation rejected every job that would wrap.
     - minor
     - A store or rescore job is valid when it covers at most 2,048 REs, and its window wraps.
     - ``top_full_iter_window_wrap`` and ``top_nolr_iter_window_wrap`` (a store and its rescore across the end of the window).

Review of the changes after release 1.1
---------------------------------------

The reset registers of the units, the 18-bit words of the final size reduction, the clamp of the bounds and the flow checks of the whole-design synthesis were reviewed in the same way after they were made, by cases worked against the requirements and the tree.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - RC1
     - A final group overflows after the groups above it have pushed its row beyond 16 bits. The group is dropped, no later group changes the row, and the context leaves with the low 16 bits of it, so detection runs on an R that is not the reduced channel and its REs carry no flag. The cap-255 population of ``make model-full`` has such contexts.
     - serious
     - A context whose final size reduction drops a group is marked in error as for a framing error of its matrix, so its REs leave with ``tuser[8]``. A dropped group leaves the context short of size reduction even when its words fit, so every dropped group marks it.
     - ``lll_wide_row`` on full and noiter, checked bit-exact, and the error-mark assertion of the reduction checker in every top-level test.
   * - RC2
     - The bounds are clamped to ``[-127, 127]``, so a lattice point beyond the clamp cannot be reached. At 256-QAM a bound passes the clamp in 19 of 20,000 random channels of 8 layers on 8 ports.
     - minor
     - None. The centers of the search end at 128 too, and a clamp of 255 changes no LLR at 8 layers and 256-QAM from 24 to 32 dB. The numerics note states the effect.
     - ``make bound-clamp``.
   * - RC3
     - CAP excused the size condition, although the final size reduction runs after a capped loop, so a capped context whose final size reduction was skipped passed every check. DEGENERATE excused both conditions at any ``sigma^2``.
     - minor
     - CAP excuses only the Lovasz condition, and DEGENERATE excuses both only at ``sigma^2 = 0``, in the numerics note, the model tests, the reduction checker, the monitor and the readback check.
     - ``unit_lll``, ``lll_cap`` and the checker and monitor in every top-level test. A final size reduction skipped after CAP fails them.
   * - RC4
     - The unit test built the channel that had broken the size condition, but under ``+lll_word_limits`` an OVERFLOW on it would have been noted instead of failed.
     - minor
     - Those contexts must end without OVERFLOW and without CAP whatever the plusarg.
     - ``unit_lll``.
   * - RC5
     - To allow for the cycle in which ``rst_n`` falls, the ingress checker excused a source that withdraws a held beat at any time.
     - minor
     - A withdrawn beat is excused only when the unit is in reset in the next cycle.
     - The ingress checker in every top-level test. A source that drops a held beat outside reset fails it.
   * - RC6
     - ``make synth`` read only the maximum delay of the ports, passed any number of reset registers, and stopped the QR array's reset net at the AND of the datapath reset.
     - minor
     - Every port needs a timed hold path, each build has a fixed count of reset registers, and the QR array's net is followed to the array's own registers and held to the reset budget.
     - ``make synth`` on each build.
   * - RC7
     - The assertion that R is in 16 bits when the final size reduction starts could not fail, because the high bits are loaded from the sign of the same word.
     - minor
     - It is replaced by one that the design relies on: an engine's R words change during its final size reduction only in the cycle after one of its own group writes.
     - The reduction checker in ``unit_lll`` and every top-level test with the reduction.
   * - RC8
     - Whether ``unit_lll`` timed a slot wait of 3 depended on the seed, and a one-layer context whose group takes the first slot leaves a cycle later than the latency formula.
     - minor
     - The latency has a floor of 52 cycles, and an event phase sends contexts at planned slot waits.
     - ``unit_lll`` at every vector seed.

Review of the reduction's word limits
-------------------------------------

The reduction was reviewed again against the rule that it meets its size and Lovasz conditions unless its cap is reached. The review worked channels through the numerics note bit for bit, and each failing channel below is now a test. The fixes were tried on a bit-true script of the note over random populations before the RTL was written, and the plan was not reviewed apart from its writing.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - RC9
     - A basis at ``sigma^2 > 0`` with two equal columns ends DEGENERATE with the Lovasz condition broken, because the loop stopped on any due swap with ``a^2 + c^2`` below ``2^10``, which the extended channel meets at high SNR (2 layers on 10 ports at ``sigma^2`` code 6).
     - serious
     - A due swap stops only when ``a = c = 0``, which needs ``sigma^2 = 0``. Below ``2^10`` the Givens inputs are scaled by ``2^5``.
     - ``lll_equal_columns`` on full and noiter, checked from the readback, and the scaled-swap assertion and cover point of the reduction checker.
   * - RC10
     - An 8 x 8 64-QAM channel at the default cap ends with OVERFLOW after 11 swaps and the Lovasz condition broken, because the loop reduces column ``k`` only by column ``k-1`` and an entry above grows past 16 bits. A strong 2-layer channel on 2 ports does the same after 4 swaps, and so do several percent of channels whose entries span the 16-bit range.
     - serious
     - The loop holds R in 18 bits, and a size reduction or swap that would still leave its range first runs a clean-up, the final size reduction's groups, and repeats the pass. The inverse square root takes 6 cycles instead of 12, which pays for one clean-up within the preparation bound at the default cap.
     - ``lll_loop_row``, ``lll_strong_pair`` and ``lll_one_cleanup`` on full and noiter, ``unit_lll`` with its clean-up events, and ``make lll-survey`` on the uniform and near-full-scale populations.
   * - RC11
     - A swap whose rotation saturated the displacement was refused, so the loop ended short of its conditions on a basis it could reduce.
     - serious
     - The swap is made, and the context is marked OVERFLOW and in error, because its displacement no longer matches the basis.
     - ``lll_d_saturated`` on full and noiter, and the displacement assertion of the reduction checker.
   * - RC12
     - A capped context whose final size reduction drops a group for a ``T`` entry breaks the size condition, while CAP was said to excuse only the Lovasz condition.
     - minor
     - The numerics note states it. An unreduced basis can need ``T`` outside S7.0 to be size reduced, so CAP excuses the size condition too when a group was not made.
     - ``lll_capped_group`` on full and noiter, and the exemptions of the checker, the monitor and the readback check.
   * - RC13
     - A diagonal at the top of S5.10 with ``a = 0`` rounded past 16 bits in its own swap, so the swap was refused after every clean-up. The size tolerance of ``2^-9 R[j][j]`` was also tighter than the reciprocal of such a diagonal allows.
     - serious
     - The Givens pair is clamped to 1.0, and the size tolerance is ``2^-6 R[j][j] + 2`` to allow for the reciprocal's precision. The tolerance does not cover every state the words allow (RC15).
     - ``unit_lll`` with its diagonal-round context, and the model's directed tests.
   * - RC14
     - A 2-layer channel on 2 ports with a column of norm 0.05 nearly parallel to one of norm 10, at ``sigma^2 = 2^-10``, needs a multiplier of about 145 in its final size reduction. Both groups are dropped, and the context leaves with OVERFLOW and the size condition broken.
     - serious
     - ``T``, ``T^-1`` and ``mu`` are held in 16 bits in the reduction, the context, the bounds and the LLR unit (RC18).
     - ``lll_format_limit`` on full and noiter, which must end with no flag and meet both conditions.
   * - RC15
     - The reciprocal of a diagonal near 32767 is good to about ``2^-9``, so a group starting from an entry 15.5 times the diagonal leaves it above the size tolerance, and a final group can flip a reduced ``R[k-1][k]`` just above ``b/2`` and break a close Lovasz test. Both are shown on reduction states, not on a channel.
     - serious
     - None in this change. A normalized reciprocal for ``mu`` would remove it. The numerics note states the effect, and the README lists it as a known issue.
     - ``make lll-survey`` (no such break in its populations).
   * - RC16
     - At ``sigma^2 = 0`` the rule that OVERFLOW marks a singular basis also excuses a full-rank basis at a limit of the formats.
     - minor
     - A basis counts as singular by a test on the reduction's input R (RC19).
     - ``lll_full_rank_zero`` on full and noiter.
   * - RC17
     - The interface note listed only a framing error and a dropped final group as causes of the error mark.
     - minor
     - The interface note lists every cause and refers to the numerics note.
     - ``lll_d_saturated`` and ``lll_one_cleanup`` check ``tuser[8]`` against the model.

Review of the 16-bit transform
------------------------------

Two more channels broke the conditions without CAP at the default cap, and both are now tests. The fix widens ``T``, ``T^-1`` and ``mu`` to 16 bits and gives the singular basis a test of its own. A reviewer who had no part in the plan then worked it through the requirements and a bit-true script of it, before the RTL was finished, and found RD1 to RD8. RD3 changed the plan, because the first draft saturated ``T^-1`` instead of refusing the update.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - RC18
     - Three correlated layers on 3 ports at ``sigma^2`` code 17 end with OVERFLOW after 6 swaps and the Lovasz condition broken, because the clean-up cannot make a group whose multipliers take ``T`` to 182. Correlated channels at the default cap break a condition this way in about 0.2 % of draws.
     - serious
     - ``T``, ``T^-1`` and ``mu`` are held in 16 bits wherever they are kept. The numerics note derives the width of ``T`` from the ranges of the interface.
     - ``lll_correlated_three`` on full and noiter, checked from the readback, the same context in ``unit_lll``, and the correlated population of ``make lll-survey``.
   * - RC19
     - A full-rank channel at ``sigma^2 = 0`` whose columns differ by a few percent ends with OVERFLOW and the Lovasz condition broken, and every check excused it because any context at ``sigma^2 = 0`` with OVERFLOW counted as singular.
     - serious
     - The 16-bit words reduce it. A basis counts as singular only when the reduction's input R has a zero diagonal or a row of its inverse above 1/4 in norm, and then excuses the conditions only with DEGENERATE or OVERFLOW.
     - ``lll_full_rank_zero`` on full and noiter, the same context in ``unit_lll``, and the model's tests of the singular rule.
   * - RD1
     - A channel built as the product of a Rayleigh channel with a unimodular matrix of large entries (3 layers on 8 ports, ``sigma^2`` code 1) needs an entry of R past 20 bits in a clean-up group, which is not made, and the Lovasz condition breaks. About 1 % of such channels do so at the default cap.
     - serious
     - None in this change. It needs R held in about 32 bits in the loop and the groups, and a normalized reciprocal for ``mu``. The numerics note lists it under the limits of the formats, and the README lists it as a known issue.
     - The model's expected failures at the 20-bit limit, ``unit_lll_strict`` (known failure) and ``lll_swap_saturates`` under ``+lll_word_limits``.
   * - RD2
     - With R widened, a clean-up group of a constructed channel needs a ``T`` entry of 292,944 although the finished basis needs 30, so the width argument holds for a finished reduction only.
     - serious
     - None in this change. The numerics note states that the argument bounds a size-reduced basis and lists the intermediate words under the limits of the formats.
     - ``make lll-survey``, which counts every OVERFLOW by its cause.
   * - RD3
     - The first draft saturated a ``T^-1`` entry past its word and marked the context in error, which breaks the rule that ``T`` times ``T^-1`` is exactly the identity (a clean-up group at a cap of 110 formed 68,804 where the finished entry is 67).
     - serious
     - An update whose ``T^-1`` leaves its word is not made, as for ``T``.
     - The reduction checker, the monitor and the readback check assert ``T T^-1 = I`` on every context, and ``unit_lll`` has contexts whose ``T^-1`` would leave its word.
   * - RD4
     - ``lll_format_limit`` now ends with no flag, but its bounds pass the clamp of the lattice integers, so most transmitted points of its REs are out of the search's reach. Before the change the context was marked in error.
     - serious
     - None in this change. The numerics note (Bounds) states the clamp and what it costs, and the README lists it as a known issue. Wider lattice integers would remove it.
     - ``make bound-clamp``, which counts the channels and REs past the clamp.
   * - RD5
     - The singular test at ``sigma^2 = 0`` also excused singular bases that met the conditions, depended on ``sigma^2`` where the unit test gives R directly, and the readback check had no view of the input R.
     - minor
     - The test depends on R alone and excuses only a context with DEGENERATE or OVERFLOW. The monitor decides it from the QR beats, and the readback check takes its verdict.
     - The monitor and readback checks in every top-level test, and ``unit_lll``.
   * - RD6
     - The width argument used the exact extended channel, while the reduction sees the rounded QR output, whose smallest singular value was measured down to 0.92 of ``sigma``.
     - minor
     - The numerics note states the bound on the QR output, about 9,950, within the 16-bit range.
     - None needed, a statement of the note.
   * - RD7
     - Wider products could add a stage to the loop or the final size reduction, and every stage costs up to 30 cycles against 3 to spare.
     - serious
     - No stage was added. The final size reduction takes its products in narrow exact form and spreads ``T`` and ``T^-1`` over the two cycles between its groups.
     - ``unit_lll``, which times every paced context against the latency formula, and the layouts of the reduction rows.
   * - RD8
     - The readback words of fields 2 and 4 change their layout, and the block has no register that tells host software which layout it has.
     - minor
     - The interface note gives the layout, and the README states the change.
     - ``ctx_readback`` on every build.
