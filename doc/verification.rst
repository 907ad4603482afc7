Verification
============

Expected values come from one bit-true transaction model in Python and NumPy (``dv/model``), written from the interface specification and the numerics note without reading the RTL. The model turns a test case (``dv/tests/cases/*.json``) into the stimulus of the three input streams, the host's register script and the expected m_llr beats. The SystemVerilog testbench (``dv/tb``) plays the stimulus through its plant models and compares every output beat with the model's. Where the RTL and the model disagree, the specification decides which one is fixed.

The testbench runs in the simulator, and it must also build in the open simulator that measures coverage (tools/README.rst). Every top-level test starts from a random two-state state of the design, so nothing relies on initial values, and runs with every assertion of the bound checkers on from its first clock edge. Before that edge the units' reset registers hold their random start values, so the assertions of the design are off until it has loaded ``rst_n`` into them.

Plant models
------------

* Channel-estimator source on s_ch and RE-demapper source on s_re, with the gaps that a case asks for and random gaps elsewhere. The channel source can be paced at one matrix per period, and it can also offer each job's matrices as their bank comes up, that is once the earlier job on the same bank and PRBs has left m_llr, with the period counted from the matrix before (``prep_loaded``).
* Host BFM on AXI4-Lite, which runs the model's register script, checks every response, polls status and reads contexts back (see Context readback).
* Sink on m_llr with random backpressure (a ready percentage, bursts and long holds).
* LDPC-decoder model on s_apr (``dv/tb/tb_ldpc.svh``). For each rescore job it waits until the sink has taken the last beat of the store job it depends on, then for a decoding delay set per test, and then sends the a priori LLRs that the model generated from the store job's transmitted bits at the reliability the case asks for, with random gaps. It can also hold them until s_re has taken the first beat of a named later job.

Checkers
--------

Bound checkers with concurrent assertions sit on every handshake, FIFO and invariant:

* ports: AXI4-Stream and AXI4-Lite rules, nothing accepted and nothing valid while ``rst_n`` is low and in the first cycle with ``rst_n`` high after it, and every source keeping a beat that is not taken until ``rst_n`` falls (``dv/tb/tb_port_checker.sv``). Ingress sees a beat withdrawn at ``rst_n`` a cycle before its own reset, so its checker allows a held beat to change or go only in the cycle before that reset;
* jobs: every RE of a job leaves once and in order, each job emits exactly its RE count with TLAST on its last beat, framing errors included (``dv/tb/tb_job_checker.sv``);
* reduction: on every context of every top-level test in the reduction builds, ``T T^-1 = I`` exactly, ``T`` and ``T^-1`` within ``[-32767, 32767]`` and the identity past the job's levels, the swap count within the cap, R upper triangular with a non-negative diagonal, the size and Lovasz conditions within the numerics note's tolerances and exemptions, the singular test on the QR's R as it enters the reduction, the bounds from the rows of ``T^-1`` clamped to ``[-127, 127]``, no row of R or Q wiped by the reduction, the error mark of the matrix kept, a mark added only with OVERFLOW and always present with CAP and OVERFLOW together, and R against ``Q^T Hbar T`` from the sorted channel on the QR input unless OVERFLOW is set (``dv/tb/tb_prep_monitor.sv``). The top-level testbench cannot see the rows of Q for the ``sigma I`` part of the extended channel, so for ``sigma^2`` above 0 the monitor checks ``R^T R`` against ``T^T (H^T H + sigma^2 I) T`` instead, with the numerics note's tolerance squared. The reduction unit's checker asserts the conditions with the same exemptions and the rules of the unit itself (below);
* context preparation: every matrix from its last s_ch beat to its context READY, held to 1,024 cycles in tests whose channel source is paced at one matrix per 336 cycles or slower (``dv/tb/tb_prep_timer.sv``), and every write hold of the context store within its per-beat limit and 32 cycles per context (``rtl/tgl_ctx_check.sv``), with the worst holds of each test reported (``dv/tb/tb_write_hold.sv``);
* resets: no input or register channel takes a transfer in a cycle with ``rst_n`` low or in the first cycle with ``rst_n`` high after it, a register access offered in that first cycle is taken exactly in the next one, none between the SOFT_RESET response and flushing, at least 16 cycles with every ready low before flushing, and beats held through a reset taken as specified (``dv/tb/tb_env.svh``);
* iterative pass: window reads only after the store REs listed before them, no store write over an entry still to be read, the queue bounds, one rescored RE out per RE in and in order, and the rescore pipeline's fold (ready low exactly in the cycle after each issue, every result 18 cycles after its issue, results at least two cycles apart) (``rtl/tgl_iter_check.sv``);
* units: the RE path timing contract, the consumer cache read windows, context ownership (claim only FREE, READY only from BUSY, release only the owner's), the tree's per-stage latency and its K-smallest survivors, the QR interval and latency, the egress stream rules and credits, and the a priori side ending and waiting only on handed-over rescore jobs (``rtl/*_check.sv``).

The reduction checkers (``rtl/tgl_lll_check.sv`` with ``rtl/tgl_lll_clean_check.sv`` for each engine, and ``rtl/tgl_lll_result_check.sv`` for the contexts that leave) are bound into every simulation of the reduction, the unit test included. They assert:

* the stream rules: beats held while stalled on both sides, the beat order, one header through each context, contexts out in arrival order with the header they came with, and each engine's output released only in its turn;
* the loop: no swap dropped or lost by the Q log and the log within its depth, one writer of an engine's state per cycle, no iteration in loop stage 2 or 4 when one resolves, and the reciprocals exactly 6 cycles after their swap;
* swaps: the Lovasz test with ``a`` inside 16 bits, every due swap started, none started with ``a = c = 0`` and such a swap due only at ``sigma^2 = 0``, one swap outstanding at a time and each one made or refused, ``d`` after a swap equal to its rotation by the logged Givens pair, and the new diagonal inside ``[0, 32767]``;
* clean-ups: one starts only on a word limit of the loop and only while the cap leaves one (``max(1, ceil(C / 16))`` at cap ``C``), the loop never goes on past a word limit without its clean-up or after a limit or a dropped group ended it, the loop writes no array during a clean-up, no swap or reciprocal is outstanding when the final size reduction starts, the clean-up ends in the cycle after the final unit is done, and its overflow equals its dropped groups;
* the final size reduction: every group resolved, 4 cycles apart, one group committed at a time over both engines, R changed during a run only by a group write and never by the loop, row ``j`` inside 16 bits after its group, the unit's overflow equal to its dropped groups, and every entry inside 16 bits at the end of a run that made every group;
* the error mark and OVERFLOW: the mark is that of the matrix, of a group dropped in a clean-up or in the final size reduction, or of a saturated ``d``, and OVERFLOW is that of a dropped group, a saturated ``d`` or a loop that ended on a word limit;
* the results: ``T`` and ``T^-1`` inside ``[-32767, 32767]``, R upper triangular with a non-negative diagonal, the swap count within the cap, the size and Lovasz conditions, and ``LLL_LAT_MAX`` from the last beat in to the last beat out for a context with a cap of at most 16 when no stall and no context with a larger cap could have held it behind the one ahead.

The exemptions are those of the numerics note. A singular basis excuses both conditions when its context ends with DEGENERATE or OVERFLOW, and must meet both when it ends with neither. CAP excuses the Lovasz condition, and with a group not made also the size condition. DEGENERATE and OVERFLOW excuse nothing by themselves. A basis counts as singular when a diagonal entry of the QR's R in the leading ``n`` dimensions is 0 or a row of its inverse, taken on the codes by back substitution, has a norm above 1/4, whatever its ``sigma^2``. The monitor judges every context from the RCOL beats into the reduction, and the testbench hands its verdict to the readback check, which never sees that R. The checker sees the dropped groups. The monitor and the readback check see only the status, so they take CAP with OVERFLOW for a dropped group, which also excuses the size condition of a ``d`` saturated under CAP.

A final group that would take a word of R out of its range is not made, so its context ends with OVERFLOW and can break the size condition with nothing to excuse it. The README lists this under Known issues. The tests whose stimuli build such bases run with the plusarg ``+lll_word_limits``:

* ``lll_swap_saturates`` on every build that runs it, in the test command, the soak and the coverage runs (``TB_WORD_LIMIT_TESTS`` in ``dv/tb/tb.mk`` gives the reason, and ``TB_PLUSARGS_NAME`` gives a top-level test its plusargs). Every other test must meet both conditions or be excused by CAP or a singular basis;
* ``unit_lll`` (``dv/unit/lll/unit.mk``).

With the plusarg, the checker notes a broken condition instead of failing it when the context reached a limit, that is, a group was not made or the loop ended on a word limit. A saturated ``d`` alone is not a limit, because it leaves both conditions to hold. The monitor notes a broken condition on any context with OVERFLOW. Each prints a note that names the context, its status and the broken condition, counts the context, and prints the count at the end of the test. Without the plusarg such a context fails, and a context without OVERFLOW that breaks a condition fails either way. The readback check of the conditions (Context readback) takes no plusarg. ``unit_lll_strict`` runs ``unit_lll`` at the same vector seed without the plusarg, so the residue stays visible as a known failing test.

A cycle watchdog ends a test that makes no progress.

Unit tests
----------

Only the hardest units have testbenches of their own. Their expected values come from the model as well.

===============  ===========================================================================
Test             Content
===============  ===========================================================================
unit_qrd         random matrices at every layer and port count at full rate, with backpressure
                 and gaps, and corner matrices (zero, sigma^2 = 0, equal columns, one layer,
                 full scale), against the model's QR, with interval and latency asserted
unit_kbest       full-rate runs over every K, L and modulation, ties, centers outside the
                 bounds, narrow and shifted bounds, bit-exact lists and per-stage latency
unit_lll         the reduction unit against the model, every beat, status and header, in six
                 phases, with the reduction monitor on every context, both conditions on the
                 directed contexts and the latency of every paced context against the formula
                 of its events (Reduction unit test, below)
unit_rotllr      rotation and LLR units against the model on random contexts and lists, the LLR
                 unit with and without reduction and store (random unimodular T)
unit_lll_strict  ``unit_lll`` at the same seed without ``+lll_word_limits``, listed in
                 ``KNOWN_FAILING``
unit_regs        the register file through the offsets and fields of ``sw/tgl_regs.h``,
                 validation, a full 512-entry table, clients, soft reset phases, readback,
                 the wait code of the oldest job against the seqs the sides report, and the
                 concurrent requests listed below
unit_ram         every macro shape of the RAM wrapper against a reference array
model            the model's own tests, including an independent loop implementation
accuracy         bit-true against double precision at BER 1e-3 (quick mode), with reduction
rescore_ber      BER after rescoring falls as the a priori reliability rises (quick mode)
===============  ===========================================================================

The register unit test also checks the rules of the interface note where two requests meet on one
register:

* a read and a write of one register taken at the same edge (JOB_TAG, JOB_WIN, IRQ_EVT_EN, CTX_ADDR,
  ERROR and CNT_RE_IN), where the read must return the value before the write;
* all five counter events and all nine event bits of ERROR in one cycle, each taking effect;
* every counter at its 32-bit limit, wrapping to 0 and on to 1 (and once with events on consecutive
  edges), with the other counters unchanged. Events cannot bring a counter near 2^32 in a short run, so
  the test forces the counter register to the start value for one edge and then releases it;
* writes to every counter, and the SOFT_RESET write, with every counter event held high from two
  cycles before the write until two cycles after its response, so that every event counts and the
  write changes nothing;
* an ERROR bit cleared by the host while an event sets the same bit or another one, with the event
  placed from two edges before to two edges after the clearing edge. The test first measures, from
  ``irq`` alone, the edge at which a clearing write and an event change the bit (``irq`` follows the
  bits one edge later), then checks ``irq`` after every edge of each trial and the final ERROR value.
  At the clearing edge the bit must stay set and ``irq`` must not drop, and a masked bit set in that
  cycle must leave ``irq`` falling. ``EVENT.JOB_DONE`` takes the same sweep, read back after each trial,
  with the edges measured for ERROR;
* a push into a full table against the advance of the last client that frees the oldest entry. The
  test first measures, from the count field of STATUS alone, the edge at which a push is counted and
  the edge at which the freed slot shows (a read presented 2 edges after the push and 1 edge after the
  advance is the first to show either). The push is then placed from two edges before to two edges
  after the freeing edge. A push that would be counted at the freeing edge or before it must be rejected
  with TABLE_FULL and leave the count and ``JOB_LAST`` unchanged, and one counted an edge later must be
  accepted into the freed slot. No top-level test aims at that cycle;
* CTRL in every phase: RESTART while running, draining and in the datapath reset, SOFT_RESET while
  draining, in the datapath reset and while flushing, and both bits in one write while running (a soft
  reset starts) and while flushing (the block restarts). A push in draining and in the datapath reset
  is rejected with PUSH_BLOCKED and leaves the table and ``JOB_LAST`` unchanged, the datapath reset
  lasts exactly 16 cycles with writes landing in it, and ``JOB_LAST`` is kept by the soft reset;
* ``rst_n`` for two cycles with a counter at its limit and ERROR set, after which every counter,
  ERROR, EVENT, IRQ_ERR_EN, STATUS and ``JOB_LAST`` read their reset values.

Each of these checks was run against a fault planted in a copy of ``rtl/`` outside the repository,
and ``unit_regs`` failed on every one: a counter that saturates at its limit, a clear that wins over a
set in the same cycle, a read that returns the data of a write presented with it, a counter that
loses its event when another counter counts in the same cycle, RESTART acting while draining,
SOFT_RESET acting while flushing, and a SOFT_RESET write that restarts the datapath reset count.
With a full flag that also sees a slot freed in the same cycle, the push at the freeing edge was
accepted and ``unit_regs`` failed on its ERROR, STATUS and ``JOB_LAST`` reads. The job table's bound
assertion that compares the full flag with the count fails on that fault as well, so the test was also
run with that comparison taken out of a copy of the checker, and it failed in the same three reads.
In the same way, ``top_full_iter_apr_held_limit`` stopped at the cycle watchdog with the RE credits of
the package lowered from 64 to 32 (the credits must be a power of two).

``make model-full`` runs the model's long set outside CI. Besides thousands of reduction channels and sweeps at cap 255, it runs every case that needs no iterative pass in a model configuration with neither the reduction nor the iterative pass. That configuration only exercises the model's own paths and is not a shipped build.

The model's reduction tests (``dv/model/tests/test_lll.py``) check the size and Lovasz conditions on every run of their channel populations, with the exemptions of the numerics note, and the double-precision reduction is held to the same conditions. A break outside the exemptions is accepted only from a run that ends with OVERFLOW at a limit of the formats that the note lists and that marks its context in error. The test finds the limit by running the reduction again under the record of refused updates of ``dv/model/lll_survey.py``. Directed forms of R cover a final group that takes a row above it past 16 bits while a lower group brings it back, a group that would take a row above it past 20 bits, and a row with a zero diagonal that stays outside 16 bits and leaves as its low 16 bits. ``test_lll_directed.py`` holds the channels of the first seven directed top-level tests (Top-level tests) and two more to their flags and loop ends, and to both conditions where nothing excuses them. It also covers the Givens pair scaled below ``rho2 = 2^10``, the 18-bit word limit of the loop and the 16-bit limit of a new diagonal, a clean-up that repeats its pass and one that ends the loop on a dropped group, the clean-ups of each cap, and a swap that saturates ``d``, which marks the context. A skipped group must leave its row as the groups above left it, and the element loop must skip the same groups on every run of the populations (``test_error_mark.py``, where the error mark of such a context is also followed into the REs, the last beat and the window entries of a top-level job). The channel of ``lll_word_limits`` must take 16 swaps and meet both conditions without OVERFLOW at every modulation. The element-by-element loop of ``lll_reference.py`` is written separately from the model and must agree with it on every field and flag.

Reduction unit test
~~~~~~~~~~~~~~~~~~~

``unit_lll`` drives the reduction unit alone with the QR beats, headers and sorted channels that ``dv/unit/lll/lll_vectors.py`` writes from the model, and compares every output beat, its status and the outgoing header, error mark included, with the model's. The reduction monitor checks every context as it does at the top level, and the reduction checker is bound in. A context planned for a flag or an event (CAP, OVERFLOW, a clean-up and so on) is drawn again until the model shows it, so every run holds the cases it was planned with. The contexts run in six phases:

==============  ===========================================================================
Phase           Contexts and traffic
==============  ===========================================================================
random          every layer count with every modulation, ``sigma^2`` codes from 0 to 65535
                and caps 0, 1, 16 and 255, cap-heavy channels that reach caps 0, 1 and 16,
                equal and zero columns at ``sigma^2 = 0``, zero and full-scale channels,
                zero columns that end both capped and degenerate, the channel of
                ``lll_word_limits`` at every modulation (required to end without OVERFLOW
                and CAP), a given R whose row with a zero diagonal leaves 16 bits in the
                final size reduction, and overflowing contexts, two with a displacement near
                full scale. The input has random gaps and the output random backpressure
                with holds of up to 200 cycles
interval        24 cap-heavy 8-layer channels at cap 16 with at least 46 loop passes, the
                four longest loops of 96 further draws, random contexts, the directed
                contexts, and contexts that saturate ``d``, keep or drop the groups of a
                clean-up, or drop final groups, at one matrix per 336 cycles
back_to_back    24 slow and 8 random contexts without gaps
hard_reset      12 random contexts, the third cut by ``rst_n`` during its input
datapath_reset  the same with the datapath reset
events          one-layer contexts and a two-layer context that swaps at ``k = 1``, each sent
                so that its final size reduction meets a planned slot wait, and the channel
                of ``lll_one_cleanup`` four times with its clean-up placed at each slot wait
==============  ===========================================================================

The directed contexts are the channels of ``lll_equal_columns``, ``lll_loop_row``, ``lll_strong_pair``, ``lll_capped_group``, ``lll_wide_row_codes``, ``lll_one_cleanup`` and ``lll_d_saturated`` and two of the unit's own. In ``diagonal_round`` the QR saturates ``R[0][0]``, and the clamp of the Givens pair keeps the new diagonal of a later swap inside 16 bits, so that swap is made. In ``swap_cleanup`` a swap rotates a word past the loop's 18 bits, and the clean-up that follows makes every group. Each directed context comes in without the error mark and must meet both conditions, with the note's exemptions, whatever the plusargs.

The testbench times every context of the interval, back-to-back and event phases. It walks the model's loop passes with the engine and slot phase of the context and requires it to leave exactly when the formula of ``doc/design.rst`` (Reduction latency) says, or exactly 42 cycles after the context ahead when that is later. An event context must also meet its planned slot wait. The test further requires:

* for every context with a cap of at most 16, the formula at the longest slot waits within the bound of its cap, and that bound at the default cap within the 578 cycles that the preparation limit of 1,024 cycles leaves after the 442 cycles before the reduction and the 4 after it;
* the worst latency at the default cap within ``LLL_LAT_MAX``, and the interval over the back-to-back contexts within 336 cycles;
* among the timed contexts, at least one swap at ``k = 1``, one above, one reciprocal wait, one swap past the loop's words, one final group above group 0 not made, one clean-up, one clean-up that drops a group, clean-up slot waits 1 and 3, a final slot wait of 3, one context at the unload floor, one scaled swap and one saturated ``d``;
* among all contexts, CAP at caps 0, 1 and 16, OVERFLOW, DEGENERATE, and CAP with DEGENERATE;
* 2 to 8 contexts lost to the two resets, every other context checked, and the monitor checking the same contexts and failing none.

At vector seed 1 the run checks 274 of its 278 contexts, all equal to the model, and 4 are lost to the resets. Under ``+lll_word_limits`` the checker and the monitor each note 6 contexts, all with OVERFLOW, a dropped group and ``sigma^2`` code 16, and ``unit_lll_strict`` fails on the same 6 (``make run-unit_lll run-unit_lll_strict``).

Top-level tests
---------------

=====================================  ======================================================================
Test                                   Content
=====================================  ======================================================================
regs                                   reset values, access types, SLVERR, W1C, shadows, validation errors
status_wait                            single_layer_qpsk, then a job pushed without its matrices, whose
                                       STATUS wait code must read 1 (s_ch)
random_mixed_a, random_mixed_b         random jobs over layers, ports, modulations and K with backpressure
random_k_sweep                         K from 1 to 8
layers_back_to_back                    jobs with different layer counts back to back, each of the seven
                                       pairs required to meet in the block (the first RE of a job taken
                                       before the last beat of the job ahead leaves)
layers_modulations                     every layer count with every modulation, one PRB each
rank_deficient                         two equal columns
noise_zero                             noise variance zero
center_outside                         SIC centers outside the lattice bounds (the model fails the case if
                                       no center of a live parent rounds outside its level's bounds)
shared_bit                             all survivors sharing a bit (the model fails the case if no list of
                                       two or more candidates shares a bit)
single_layer_qpsk                      single-layer QPSK trees
llr_bias                               a sample midway between two levels gives LLR 0
bank_reuse, bank_reuse_short           reuse of a bank back to back, and a one-PRB job between two jobs
bank_reuse_disjoint                    a job on other PRBs of the same bank, whose contexts are claimed when
                                       the job before it releases its own, then a job on the first job's PRBs
read_ahead                             30 one-PRB jobs and a job of 8 PRBs, s_re held after the first RE
                                       until every context of the last job is READY (the case is written
                                       by ``dv/tests/read_ahead.py``)
re_early_last, re_early_last_split     early TLAST on s_re (missing REs, a lone first beat), then a clean job
re_late_last                           late TLAST on s_re, then a clean job
re_late_last_wide                      late TLAST on s_re with two-beat REs, the error on the job's last beat only
ch_early_last, ch_late_last            early and late TLAST on s_ch, then a clean job
invalid_descriptor                     rejected pushes between valid jobs
hard_reset                             rst_n alone in mid-traffic, with a register write and an ID read
                                       offered in the first cycle with rst_n high and required to be taken
                                       in the second
soft_reset                             soft reset alone in mid-traffic, accesses after the restart
soft_reset_hold                        soft reset while a beat is held on m_llr, the closing beat
flush_restart                          a stale input beat during the soft reset does not shift the next job
packing_gaps                           one-layer QPSK and 8-layer 64-QAM packing with gaps on s_re
throughput, throughput_full            sustained rate with channels streaming into alternate banks
latency_resident                       latency of every RE with the context resident
job_boundaries                         seven jobs of different layer counts, modulations, K and port counts
                                       (1 to 16) with every context resident, s_re without gaps and m_llr
                                       never held: every RE taken by s_re within 4 cycles of the one before,
                                       the six pairs of jobs meeting in the block, and every latency within
                                       224 cycles
latency_configs                        latency of every RE of 42 jobs of one PRB and two symbols, REs back
                                       to back: 1 to 8 layers with every modulation at K = 8, K 1 to 7 at 8
                                       layers and 64-QAM, and three jobs on 1, 2 and 7 ports
latency_configs_gaps                   the same jobs with a gap of 1 to 4 cycles before 60 % of the s_re
                                       beats (both cases are written by ``dv/tests/latency_configs.py``)
``*_backpressure``                     the same case with heavy random backpressure on m_llr
lll_cap                                cap-heavy channels that reach the cap of 16, and a cap of 255, with
                                       CNT_LLL_CAP and the ERROR bits checked
lll_degenerate                         equal columns at sigma^2 = 0 in several layer counts
lll_cap_degenerate                     channels with a column of one LSB at sigma^2 = 0, whose reduction
                                       ends both capped and degenerate at caps 0, 1 and 2 (and degenerate
                                       alone at 16)
lll_corner                             the corner cases of the requirements with reduction on, required to
                                       reach SIC centers outside bounds that T^-1 moved, shared bits and
                                       candidates quantized to the constellation by the back-transform
prep_paced                             cap-heavy channels at one matrix per 336 cycles, every context
                                       timed against 1,024 cycles
prep_loaded                            six jobs of 12 PRBs on alternating banks, each job's matrices
                                       offered as their bank comes up and then one per 337 cycles, so
                                       contexts are prepared at varying phases against the loads of the
                                       other bank, every context timed against 1,024 cycles
matrix_lead                            48 jobs of one PRB and seven symbols with cap-heavy channels at one
                                       matrix per 336 cycles, the first RE of each PRB presented 1,100
                                       cycles after the last s_ch beat of its matrix and the others at full
                                       rate: no RE admission may wait for its context (a monitor bound
                                       into RE ingress counts the lost slots), s_re must take every RE
                                       within 4 cycles of the one before unless the lead held it back, and
                                       ``+matrix_lead=N`` runs another lead (the case is written by
                                       ``dv/tests/matrix_lead.py``)
credits_full                           random_mixed_b with m_llr held until egress holds every credit,
                                       s_re required to stay stalled for 300 cycles after that
iter_store_rescore                     store and rescore over layers, modulations, K and a priori kinds
iter_dr4                               a permuting channel, jobs reusing both banks, then the rescore
iter_dr7                               all-zero a priori LLRs reproduce the first pass, sigma^2 = 0 too
iter_dr8                               store, rescore, non-overlapping store, decoder waits for the latter
iter_truncated_store                   erased REs of a cut store job come out as erasures
iter_ch_error                          the rescore of a store job whose matrix had a framing error
iter_unwritten                         rescores of never-written entries and of a modulation mismatch
iter_apr_early_last                    early TLAST on s_apr
iter_apr_late_last                     late TLAST on s_apr
iter_window_wrap                       store and rescore across the end of the window, held stores
iter_soft_reset                        soft reset during a rescore, then a clean store and rescore
iter_status_wait                       STATUS shows s_apr while the decoder holds its LLRs
iter_status_held                       STATUS shows m_llr for a detect job whose beats are held while a
                                       rescore job waits behind it, then s_apr once the rescore job is
                                       the oldest
iter_status_second                     two store and rescore pairs, STATUS shows s_apr for each rescore
                                       job once it is the oldest, the second after the first has left
iter_status_apr_held                   STATUS shows s_apr while the oldest job, a rescore job, has its
                                       output held on m_llr and waits for the rest of its a priori LLRs,
                                       with one-beat and two-beat REs, and again once m_llr is released
iter_status_apr_stalled                STATUS shows m_llr while the oldest job, a rescore job, has an
                                       a priori beat presented that the block does not take because its
                                       output is held, with one-beat and two-beat REs
iter_status_held_apr_waiting           STATUS shows m_llr while the oldest job's beats are held and s_apr
                                       is ready with no beat presented for a younger rescore job, first
                                       behind its store job and then behind a detect job with a store
                                       job after it, and s_apr once m_llr is released and the rescore job
                                       is the oldest
iter_status_apr_drop                   STATUS shows s_apr for the next rescore job while the a priori side
                                       still drops the beats after a late TLAST, and again once it has
                                       dropped them
iter_apr_before_store                  a priori LLRs presented while the store job still detects
iter_rate                              rescore rate at 8 layers, 64-QAM, K = 8, s_apr at full rate, held to
                                       2 cycles per RE
iter_wide_penalty                      store and rescore pairs over 1 to 8 layers and every modulation
                                       whose metric differences reach 1,024 and more, with products below
                                       and above the 2^40 cut (the model fails the case if it falls short)
iter_push_on_pop                       40 groups of a rescore job and three detect jobs, the a priori
                                       LLRs held until the first detect job streams and then decoded for
                                       123 cycles, so the next rescore job is pushed within a few cycles
                                       of the head job's pop and exactly on it in several groups (the
                                       case is written by ``dv/tests/iter_push_on_pop.py``)
iter_apr_held_credits                  a rescore job whose a priori LLRs are held until s_re has taken the 60
                                       REs of the detect job behind it and the first beat of the next, and
                                       then decoded for 400 cycles, with s_re required to be stalled with
                                       every credit taken when the decoding time ends
iter_apr_held_limit                    a rescore job whose a priori LLRs are held until s_re has taken exactly 64
                                       REs of the four detect jobs pushed after it (1, 2, 4 and 8 layers,
                                       one-beat and two-beat output REs), the limit of the host rule, and
                                       then sent at once (the ``apr_hold_res`` key of a rescore job)
iter_hard_reset_store                  rst_n in the middle of a store job and then of a rescore job
iter_soft_reset_store                  soft reset in the middle of a store and of a rescore with every
                                       input stalled
lll_reset_prep                         rst_n and then a soft reset, each while a cap-heavy context is in
                                       preparation
lll_zero_column                        zero channel columns at sigma^2 = 0 in 3, 4 and 8 layers, which end
                                       DEGENERATE, then a clean job
lll_swap_saturates                     four DFT-like channels on 16 ports at sigma^2 = 1e-3, kept from draws
                                       whose next swap would saturate R. The 256-QAM context drops final
                                       group 2 for a word of R, ends with OVERFLOW and its REs marked, and
                                       breaks the size condition (noted under ``+lll_word_limits``). The
                                       others end without a flag. Then a clean job (the cases of
                                       ``lll_zero_column`` and ``lll_swap_saturates`` are written by
                                       ``dv/tests/lll_given_channels.py``)
lll_word_limits                        one directed 8-layer channel on 8 ports at sigma^2 code 8 and cap 16,
                                       which takes 16 swaps and must end without OVERFLOW, at 256-QAM, QPSK,
                                       16- and 64-QAM in turn, each context read back whole with s_re held
                                       and the size and Lovasz conditions checked on R as read back, then
                                       the job's REs
lll_wide_row                           one job of three cap-heavy 6-layer contexts at cap 255, two of which
                                       end the loop on a clean-up that drops a group (the first also drops
                                       final groups), so their REs must leave with ``tuser[8]``, and one
                                       without a flag, then a job on the same contexts, with ERROR required to
                                       hold LLL_OVERFLOW and no framing bit (the case is written by
                                       ``dv/tests/lll_wide_row.py``)
lll_equal_columns                      two equal columns on 10 ports at sigma^2 code 6, swapped through a
                                       Givens pair scaled below rho2 = 2^10
lll_loop_row                           an 8-layer 64-QAM channel whose loop takes a word of R past 16 bits
lll_strong_pair                        a strong 2 x 2 channel whose loop takes a word of R past 16 bits
lll_capped_group                       7 layers on 14 ports that reach CAP with final group 4 not made, so
                                       the size condition is excused and the REs are marked
lll_wide_row_codes                     the channel of ``lll_word_limits`` at 256-QAM, whose final size
                                       reduction holds rows past 16 bits until the lower groups bring them
                                       back
lll_one_cleanup                        an 8 x 8 256-QAM channel whose loop runs one clean-up and repeats its
                                       pass, and ends without a flag or a mark
lll_d_saturated                        4 layers on 5 ports at cap 32 with a swap that saturates d, so the
                                       context ends with OVERFLOW and marked REs while both conditions hold
lll_format_limit                       H = [[0.05, 10], [0, 1]] at sigma^2 code 16, whose final groups need
                                       a multiplier of 142 and must both be made, with no flag
lll_correlated_three                   three nearly parallel columns on 3 ports at sigma^2 code 17, 256-QAM,
                                       whose loop and clean-up pass through T and T^-1 entries past 127, with
                                       no flag
lll_full_rank_zero                     a channel of the same kind at sigma^2 = 0, 16-QAM, whose QR diagonal
                                       stays at 32 codes or more, so it is full rank and must meet both
                                       conditions with no flag
ctx_readback                           every word of six READY contexts in both banks (first and last PRB,
                                       swaps, CAP, OVERFLOW and DEGENERATE) and unlisted words, two unused
                                       contexts, then every context FREE with its last owner
ctx_readback_loads                     two whole contexts read while an 8-layer job of 1,680 REs is detected,
                                       at least 300 reads during its output. Before each image the testbench
                                       reads words 0 to 2 of field 2 again 64 times each, with the AR delay
                                       stepped from 0 to 7, and at least 64 of these reads must meet detection.
                                       It then reads word 16l + 15 of field 1 (the tree word of level l) 8
                                       times for each level. This puts readback reads of the LLR memory and
                                       of every tree memory next to consumer load reads, the cover points of
                                       two reads in a row on those memories
ctx_readback_busy                      reads of BUSY contexts in both banks and of a context whose bank is
                                       refilled by a later job, with the other bank re-read meanwhile
ctx_readback_race                      CTX_DATA reads with a CTX_ADDR write three, two and one cycles ahead,
                                       in the same cycle and a cycle behind
status_waits                           the wait code of STATUS with s_ch, s_re and m_llr held in turn and
                                       while a context is prepared, and CNT_RE_IN
counters                               CNT_RE_IN over detect, store and rescore jobs, and a rescore job whose
                                       ports and K differ from those of its store job
counters_framing                       CNT_RE_IN and CNT_RE_OUT after each phase, over early TLAST on s_re
                                       (missing REs, a lone first beat), late TLAST, a store job cut short
                                       and its rescore with an early TLAST on s_apr
hard_reset_short                       rst_n low for two cycles in mid-traffic, with the next job's beats and
                                       a register access presented through it
hard_reset_sweep                       97 phases of three jobs, each ended by rst_n low for two cycles: 33
                                       cuts from 3 to 739 cycles after the first s_ch beat, 23 cycles apart
                                       (a stride prime to 4, 17 and 48), then one at every cycle from 3 to
                                       66 cycles after the first m_llr beat, which spans
                                       the first job's output, the next job's matrix arriving for its
                                       context and the second job's context load. Every register's reset
                                       value is read after each reset, and every other phase cut later than
                                       150 cycles presents its first beats and a register access through
                                       the reset (the case is written by ``dv/tests/hard_reset_sweep.py``)
hard_reset_sweep_dense                 86 phases of the same three jobs, each ended by rst_n low for two
                                       cycles at every cycle from 680 to 759 after the first s_ch beat,
                                       the 80 cycles before the first job's output starts, with two cuts
                                       inside a matrix and four after the first m_llr beat (written by
                                       ``dv/tests/hard_reset_sweep.py``)
power_up_min_reset                     rst_n low for exactly two cycles from the random start state, every
                                       register's reset value, then detect, store and rescore jobs (rejected
                                       without the iterative pass), a rescore of never-written window
                                       entries, a reused bank and PRB 272
reset_first_cycle                      every input stream presented from the first cycle of a two-cycle
                                       power-up reset, of a two-cycle rst_n and of the restart after a soft
                                       reset, each reset cut into a cap-heavy preparation, with detect, store
                                       and rescore jobs (rejected without the iterative pass), s_ch paced at
                                       one matrix per 336 cycles without gaps, s_re, s_apr and m_llr at full
                                       rate, the first push written as soon as the host can, every context
                                       timed against 1,024 cycles
status_edges                           the wait code of STATUS at the edges where a wait starts and ends:
                                       the oldest job held on s_ch in the middle of a matrix, on s_re with
                                       its contexts READY, on m_llr with all its input taken, and a rescore
                                       job on s_apr, each released for one beat (or one cycle of
                                       ``m_llr_tready``) eight times, with a STATUS read whose AR handshake
                                       falls from one edge before that beat to two edges after it, and every
                                       read held to the code that the ports give for its cycle
irq_errors                             one framing, reduction or s_apr error per phase, irq checked at every
                                       read of ERROR, with CH_LATE_LAST not enabled
carrier_slots                          two slots of the full carrier (make throughput-carrier, not in CI)
=====================================  ======================================================================

The ten directed reduction tests from ``lll_equal_columns`` to ``lll_full_rank_zero`` each run one job of one PRB alone from reset, on the channels of the model (the cases are written by ``dv/tests/lll_directed.py``). Each holds s_re until its context has been read back whole, compares every word with the model's image, the status word, ``T`` and ``T^-1`` included, checks ``T T^-1 = I`` and both conditions on what it read, and then compares the job's REs beat by beat, ``tuser[8]`` included. The last three, ``lll_format_limit``, ``lll_correlated_three`` and ``lll_full_rank_zero``, must also read CAP and OVERFLOW clear and must not count as singular, whatever the model expects, so both conditions hold there without an excuse. Their generator refuses to write these cases unless the model reduces each without a flag or a mark, finds it full rank, meets both conditions and keeps ``T T^-1 = I``.

Each top-level test runs on every shipped build it applies to, under the name ``top_BUILD_TEST`` (``full``, ``nolr`` or ``noiter``). The full build runs all of them but ``carrier_slots`` and ``throughput``, and it takes ``throughput_full`` for its rate. The builds without reduction or without the iterative pass run the tests of what they change, the corner cases of detection and ``job_boundaries``, ``status_waits``, ``counters``, ``counters_framing``, ``hard_reset_short``, ``hard_reset_sweep``, ``hard_reset_sweep_dense``, ``power_up_min_reset``, ``irq_errors``, every readback test, the tests of the serious review findings (``doc/design_review.rst``) and a smoke set (``dv/tb/tb.mk`` lists them).

Measurements print ``FIGURE`` lines into the test logs. The README quotes them with the test that measured them.

A test named in ``KNOWN_FAILING`` (the Makefile) that fails leaves ``NAME.known`` instead of ``NAME.fail``, so the test command reports it without failing. Each such test is a known issue of the README, and the test command says when one passes again. It holds ``unit_lll_strict``.

Resets in a case
----------------

A case runs as a list of phases. A phase that ends with a reset is cut, its m_llr beats are compared as far as they arrive, and the expected beats that the reset cuts off are dropped. These fields place the resets:

======================  =====  =====================================================================
Field                   Level  Meaning
======================  =====  =====================================================================
``end``, ``start``      phase  ``hard_reset`` or ``soft_reset``. A phase that ends with one is followed
                               by a phase that starts with it
``reset_cycles``        phase  cycles with rst_n low at a hard reset (8 if not given)
``cut_after_beats``     phase  the reset follows this many m_llr beats of the phase (4 if not given)
``cut_after_cycles``    phase  the first edge that samples rst_n low comes this many cycles (3 or
                               more) after the edge that took the phase's first s_ch beat
``cut_from``            phase  ``m_llr`` counts ``cut_after_cycles`` from the phase's first m_llr beat
                               instead
``early_streams``       phase  the phase presents its first beats, a JOB_TAG write and an ID read
                               from the second cycle of the reset before it, and both accesses must
                               be taken in the second cycle with rst_n high
``first_reset_cycles``  case   rst_n is low from time zero for exactly this many edges (2 or more),
                               and the first host command goes out in the first cycle with rst_n high
                               and must be taken in the second, as after every rst_n of a case. With
                               ``early_streams`` on the first phase, its beats are presented from
                               time zero
``push_first``          phase  the first push of an early phase writes only the job registers that
                               differ from their values, and the phase's register reads follow its
                               pushes
``reset_values``        case   every register's reset value is read after power-up and after each
                               hard reset, JOB_TAG excepted when the reset carried its write
``sweep``               case   the test fails unless a cut by cycles meets a job's output open on
                               m_llr and another a matrix that s_ch has taken in part
======================  =====  =====================================================================

A cut by cycles fails when its first s_ch or m_llr beat never comes, when the phase's script reaches the cut later than its cycle, and when rst_n is first sampled low at any other edge. Without ``first_reset_cycles`` a test holds rst_n low until 16 cycles after the first edge, 17 edges in all. In ``hard_reset_sweep`` the sources add no random gaps and the sink holds m_llr in a random half of the cycles without long holds, so each cut meets nearly the same point of its phase's work on every build.

Both tests were run on the full build against faults planted outside the repository, with ``make run-top_full_NAME`` pointed at a copy of ``rtl/``, of the testbench or of the model, at 3ed01d0 (the runs of ``power_up_min_reset`` with a copy of ``rtl/`` at 07d5bf3, whose testbench, model and case are the same). The rows are those of ``dv/mutants/mutants.tsv`` and ``dv/mutants/retired.tsv``:

============================================  ================  ==================
Fault                                         hard_reset_sweep  power_up_min_reset
============================================  ================  ==================
M37, tree-load flag of the context store      fails             passes
kept out of reset
M48, M14, M39                                 fails             fails
M08, LLR load register of the context         passes            passes
scheduler reset only by rst_n and the
datapath reset together
M58, M10, M31, M40                            passes            passes
expected beats of a cut phase kept (copy of   fails             not run
the scoreboard)
s_re beat presented through the reset lost    fails             not run
(copy of the testbench environment)
JOB_LLL expected to reset to 0 (copy of the   fails             fails
model)
============================================  ================  ==================

M37 is seen only by the context store's checker, which finds a tree level loaded without a trigger in the phases after 2 of the 97 resets, and no m_llr beat differs. This agrees with its equivalence proof, which compares outputs. M48, M14 and M39 are also seen by checkers of the RTL. M08 passed ``soft_reset``, ``bank_reuse_short`` and ``hard_reset_short`` as well.

The checks of ``reset_first_cycle`` and ``status_edges`` were run on the full build against faults planted in a copy of the repository outside it, with the RTL of 21c0ffa and the testbench of 2d964e2:

==================================================  ==================================================
Fault                                               Result
==================================================  ==================================================
reset of the QR array held 4 cycles after rst_n     ``reset_first_cycle`` passes (worst preparation
and the datapath reset end                          955 cycles), the first s_ch beats waiting in front
                                                    of the array
the same, held 40 cycles                            passes (959 cycles)
the same, held 600 cycles                           fails, 8 contexts above 1,024 cycles (the worst
                                                    1,492)
``llr_held`` of egress taken from a register        ``status_edges`` fails on the reads of the m_llr
                                                    wait one edge after a pulse, besides the two
                                                    failures of the s_re wait that the RTL at
                                                    21c0ffa had
==================================================  ==================================================

A reset of the QR array that outlasts rst_n by 4 or 40 cycles is therefore invisible at the ports in this test, because the first matrix waits for the array, and only a hold long enough to push a context past 1,024 cycles shows. The faults were one-line changes of ``qrd_rst_n`` in ``tgl_top.sv`` and of ``evt.llr_held`` in ``tgl_egress.sv``.

``status_edges`` expects the wait code of the cycle before each read's AR handshake (``STATUS_WAIT_DELAY`` in ``dv/tb/tb_pkg.sv``), as a register loaded in every cycle would return it by the rule for a read and a write in one cycle (interface note, Concurrent requests), and the interface note gives that delay. In the cycle after s_re takes the last beat of an RE, with ``s_re_tready`` high and no beat presented, RE ingress reports the s_re wait (2) while the assembled RE waits for its admission slot, when the RE being bound belongs to the same job. The RTL of 21c0ffa read 0 in that cycle, which gives the two failures of the s_re wait in the table above. ``status_edges`` passes on all three builds (``make run-top_BUILD_status_edges`` at cc2e12a). A stream with no beat presented and its ready low may read either its code or 0 in the test, because the block then takes no beat.

Measured figures
----------------

A cycle count is taken at the rising edge at which a beat is taken, on both sides of a figure.

* RE latency, in the cases with ``"measure": "latency"``: for every RE, from the cycle in which s_re takes the RE's second beat to the cycle in which m_llr takes its last beat. The testbench holds s_re until every context of the phase is READY, adds no random gaps of its own to s_re or s_ch and never holds m_llr. Every RE is held to 224 cycles. The test prints the worst and mean latency of the phase, the least, worst and mean latency of each job with its layers, ports, modulation, K and m_llr beats per RE, and the least and worst latency over all jobs for each beat count.
* Latency by job shape (``latency_configs``): every job after the first of its phase must give one latency for all its REs, and that latency must be the same for every job whose REs take as many m_llr beats. The first job is left out, because its first REs find RE ingress empty and wait less than the REs behind them.
* Rescore rate, in the cases with ``"measure": "rescore"``: for a rescore job of ``N`` REs, with ``e_i`` the cycle in which m_llr takes the last beat of rescored RE ``i``, the rate is ``(e_(N-1) - e_0) / (N - 1)`` cycles per RE. This is the mean interval between successive rescored REs over the whole job, without the first RE's latency. In ``iter_rate`` the decoder model sends the job's a priori LLRs once the store job's last beat has left m_llr, with no decoding time and no gaps, and m_llr is never held. The test fails when ``e_(N-1) - e_0`` is more than ``2 (N - 1)`` cycles. It also prints the longest interval between two successive rescored REs.
* Rescore latency, printed only: from the first s_apr beat taken to the first m_llr beat of the rescore job, from the last a priori beat of its first RE to the last m_llr beat of that RE, and the worst of the latter over the job's REs.

Seed soak
---------

``make test`` runs every top-level test at seed 1. ``make soak`` runs a list of top-level tests (``SOAK_TESTS``, each named ``BUILD_TEST`` as in the test lists of ``dv/tb/tb.mk``) once for every seed of ``SOAK_SEEDS``. The seed sets both the random start state of the design and the draws of the testbench (stream gaps, sink holds, host delays and decoder gaps). The default list holds the random, backpressure, framing, reset, iterative-pass and load tests of the full build and a few tests of the two reduced builds, 30 tests in all, and the default seeds are 2 to 9. The soak is not part of ``make test`` or of CI, and a run that fails in it is not added to the test command.

Each run leaves ``soak_BUILD_TEST_sSEED.pass`` or ``.fail`` in ``build/results`` and its log in ``build/tests``. The summary in ``build/results/soak_summary.txt`` has one row per test and one column per seed, and the target fails on any failed run and on any run that left no result. A name that is not in the test list of its own build stops the target before the first run. The seed of a run is the one in its name, even when ``SEED`` is given on the command line. Both lists can be cut on the command line::

    make soak SOAK_TESTS="full_soft_reset nolr_soft_reset_hold" SOAK_SEEDS="2 3"

Every test log ends with the cycles for which the sink held m_llr and the random idle cycles that the s_ch and s_re sources drew, so two seeds of one test can be compared. The seed does not change the stream gaps of ``random_mixed_b`` and ``credits_full``, whose case sets its own, nor of ``prep_loaded``, which runs without random gaps. In these three it changes the start state, the host delays and the sink holds.

=======================  ============  ====  ======  ======  =======  ========
Make target              Tests         Runs  Passed  Failed  Commit   Time
=======================  ============  ====  ======  ======  =======  ========
``soak``, seeds 2, 3     default (30)  60    60      0       74184b4  30 min
``soak``, seeds 4 to 7   default (30)  120   120     0       64f5144  20 min
=======================  ============  ====  ======  ======  =======  ========

The runs of seeds 2 and 3 went one at a time (``make -j1``) and those of seeds 4 to 7 five at a time (``make -j5``), on an 8-core machine loaded by layout and synthesis runs. The two seeds gave different draw counts on s_ch and s_re in every test whose sources draw gaps. In ``ch_early_last``, ``ch_late_last`` and ``re_early_last_split`` (noiter) only the end cycle and those counts differed, and ``re_early_last_split`` ended in the same cycle under both seeds, because its stream gaps are absorbed while its contexts are prepared. Seeds 4 to 9 were not run.

Feature coverage at the top level
---------------------------------

The table lists the features and invariants of the block with the tests that check them against the model or the interface note, at the top level unless a unit test or proof is named. A test without builds in parentheses runs on every build of its row ("all" is full, nolr and noiter). We took the tests from the lists of ``dv/tb/tb.mk`` and what each checks from the tests themselves.

=======================================  ============  ===============================================================
Feature                                  Builds        Tests
=======================================  ============  ===============================================================
Layers 1 to 8 with every modulation      all           layers_modulations, iter_store_rescore (full, nolr), lll_corner
                                                       (full, noiter)
Port counts 1 to 16                      all           layers_modulations (2 to 15), latency_resident (16),
                                                       single_layer_qpsk and job_boundaries (1 and 16), random_mixed_a
K 1 to 8                                 all           layers_modulations, random_k_sweep (full, nolr), lll_corner
                                                       (full, noiter)
Detection rate                           all           throughput_full (full), throughput (nolr, noiter), at 8 layers,
                                                       16 ports, 64-QAM and K = 8
Latency with the context resident        all           latency_resident, packing_gaps, latency_configs,
                                                       job_boundaries, latency_configs_gaps (full), and the RE path
                                                       timing contract of the unit checkers in every test
No bubble at PRB and job boundaries      all           job_boundaries (every RE taken within 4 cycles of the one
                                                       before); throughput_full (full) and throughput (nolr, noiter),
                                                       which a cycle lost at every PRB boundary would fail
Context preparation time                 all           prep_paced, prep_loaded (full), reset_first_cycle (after
                                                       each kind of reset), the matrix interval in
                                                       latency_resident
LLR values, NR order and m_llr packing   all           every test, beat by beat against the model (tkeep, one or two
                                                       beats per RE, tag, TLAST), packing_gaps
LLR rounding at a midpoint               all           llr_bias
Two equal columns                        all           rank_deficient, lll_degenerate and lll_corner (full, noiter)
Noise variance of zero                   all           noise_zero, lll_corner (full, noiter), iter_dr7 (full, nolr)
SIC centers outside the bounds           all           center_outside, lll_corner (full, noiter, also at levels whose
                                                       bounds T^-1 moved), each required by the model
All survivors sharing a bit, LLR clamp   all           shared_bit, lll_corner (full, noiter), each required by the
                                                       model
Single-layer QPSK                        all           single_layer_qpsk, lll_corner (full, noiter)
Layer counts back to back                all           layers_back_to_back, layers_back_to_back_backpressure and
                                                       job_boundaries, with every pair required to meet in the
                                                       block; lll_corner (full, noiter)
Candidates quantized by back-transform   full, noiter  lll_corner (required by the model), also reached in
                                                       rank_deficient
T T^-1 = I, size and Lovasz conditions   full, noiter  the reduction monitor and checker on every context of every
                                                       test, lll_word_limits and the directed reduction tests (on
                                                       R as read back), T T^-1 on every context read back whole,
                                                       unit_lll
Singular bases and their exemption       full, noiter  lll_degenerate, rank_deficient and lll_corner (singular at
                                                       sigma^2 = 0 without DEGENERATE or OVERFLOW, so both
                                                       conditions checked), lll_zero_column, lll_cap_degenerate,
                                                       ctx_readback and irq_errors (singular and excused),
                                                       lll_full_rank_zero (full rank at sigma^2 = 0), the
                                                       reduction monitor in every test
R upper triangular, diagonal >= 0        all           the reduction monitor (full, noiter); the model requires it
                                                       of every context it prepares, and every test compares the
                                                       tree fields through its LLRs and ctx_readback word by word
K smallest survivors at every level      all           unit_kbest (lists bit-exact with the model's selection), and
                                                       every test through its LLRs
Every RE once and in order               all           the job checker in every test, the ordering proofs
Reduction: swap cap, flags, CNT_LLL_CAP  full, noiter  lll_cap, lll_cap_degenerate, lll_degenerate, lll_corner,
                                                       lll_zero_column, lll_swap_saturates, lll_wide_row,
                                                       lll_capped_group, lll_d_saturated, ctx_readback,
                                                       irq_errors, and the reduction monitor in
                                                       every test
Reduction words and clean-ups            full, noiter  lll_loop_row and lll_strong_pair (loop words past 16 bits),
                                                       lll_wide_row_codes (final rows past 16 bits),
                                                       lll_equal_columns (scaled Givens pair), lll_one_cleanup,
                                                       lll_swap_saturates, lll_wide_row, unit_lll (each event
                                                       required), the reduction checker in every test
Error mark of a reduced context          full, noiter  lll_capped_group, lll_d_saturated, lll_swap_saturates,
                                                       lll_wide_row (``tuser[8]`` against the
                                                       model), the reduction checker and monitor in every test
Context values: QR, T, T^-1, bounds      all           every test through its LLRs, ctx_readback (every field of six
                                                       contexts), the reduction monitor (full, noiter)
Store and rescore with a priori LLRs     full, nolr    iter_store_rescore, iter_dr4, iter_dr7, iter_wide_penalty,
                                                       iter_rate (held to 2 cycles per RE)
Window order and held stores             full, nolr    iter_apr_before_store, iter_window_wrap, iter_dr8 (24 REs of
                                                       later jobs and a beat), iter_apr_held_limit (exactly 64
                                                       REs), iter_apr_held_credits (60 REs and a
                                                       beat, then every credit), iter_push_on_pop
Erased and marked window entries         full, nolr    iter_truncated_store, iter_ch_error, iter_unwritten
Rescore descriptor fields not used       full, nolr    counters (ports and K), iter_store_rescore (bank)
Store and rescore pushes rejected        noiter        regs, counters, irq_errors
Context ownership and bank reuse         all           bank_reuse, bank_reuse_short, bank_reuse_disjoint,
                                                       ctx_readback_busy, iter_dr4 (full, nolr)
s_re framing errors                      all           re_early_last, re_early_last_split, re_late_last,
                                                       re_late_last_wide, irq_errors, counters_framing,
                                                       iter_truncated_store (full, nolr)
s_ch framing errors                      all           ch_early_last, ch_late_last, irq_errors, iter_ch_error (full,
                                                       nolr)
s_apr framing errors                     full, nolr    iter_apr_early_last, iter_apr_late_last, irq_errors
Descriptor validation, rejected pushes   all           regs (every rule, TABLE_FULL, PUSH_BLOCKED), invalid_descriptor
Job table depth, channel side ahead      all           regs (512 jobs), read_ahead (31 jobs)
Register access rules                    all           regs (reset values, access types, strobes, SLVERR, W1C,
                                                       shadows, a read and a write together)
Counters                                 all           every test reads CNT_RE_OUT, CNT_JOB_DONE, CNT_MATRIX and
                                                       CNT_LLL_CAP, counters, counters_framing and status_waits
                                                       read CNT_RE_IN
STATUS                                   all           regs, soft_reset, flush_restart (phase and table), status_wait
                                                       and status_waits (wait codes 1, 2, 4 and 5), status_edges
                                                       (codes 0 to 5 at the edges of each wait), iter_status_wait
                                                       (code 3, full, nolr), iter_status_held (codes 5 and 3, full,
                                                       nolr), iter_status_apr_held (code 3 with m_llr held, full,
                                                       nolr), iter_status_apr_stalled and iter_status_apr_drop
                                                       (codes 5 and 3, full, nolr), iter_status_held_apr_waiting
                                                       (code 5 with the a priori side waiting, then 3, full,
                                                       nolr), iter_status_second (code 3 for a second rescore
                                                       job, full, nolr)
irq                                      all           every test (JOB_DONE), regs (DESC_INVALID, TABLE_FULL,
                                                       PUSH_BLOCKED), irq_errors (framing, reduction and s_apr bits,
                                                       one bit masked)
rst_n in mid-traffic                     all           hard_reset_short (two cycles, beats and accesses presented
                                                       through it), hard_reset_sweep (97 resets of two cycles, one
                                                       per cycle over 64 cycles of output and matrix arrival),
                                                       hard_reset_sweep_dense (one per cycle over the 80 cycles
                                                       before the first output),
                                                       hard_reset (full), lll_reset_prep (full, noiter),
                                                       iter_hard_reset_store (full, nolr)
rst_n of two cycles at power-up          all           power_up_min_reset
Soft reset, drain and flush              all           soft_reset, flush_restart, soft_reset_hold, iter_soft_reset
                                                       (full, nolr), iter_soft_reset_store (full, nolr),
                                                       lll_reset_prep (full, noiter)
Backpressure on m_llr                    all           random holds in most tests, credits_full,
                                                       layers_back_to_back_backpressure, the other ``_backpressure``
                                                       tests (full)
Context readback                         all           ctx_readback, ctx_readback_loads, ctx_readback_busy,
                                                       ctx_readback_race
=======================================  ============  ===============================================================

``status_waits`` passes on all three builds at e120b6b (``make run-top_BUILD_status_waits``). The register file compares the seq that each input side reports on with the oldest job of the table. The test failed on every build at ae9e8fd and 9a8bdc2, whose STATUS showed the wait of the younger job behind the oldest (1, s_ch) where the interface note gives 5 (m_llr), once the oldest job had taken all its input and its first beat was held on m_llr.

``iter_status_apr_stalled``, ``iter_status_apr_drop`` and ``iter_status_apr_held`` pass on the full and nolr builds (``make test`` at 696b335). The register unit reports a held m_llr whenever the channel side has passed the oldest job and no input side waits, and the a priori side reports a wait on s_apr while it drops the tail of a late packet. With the decoder holding back the rest of the a priori LLRs and m_llr held, STATUS reads 3. The first two tests failed on both builds on the RTL of 9e1ff3d, which read 0 with m_llr held and an a priori beat presented and not taken, where the test expects 5, and 0 for the next rescore job while the a priori side dropped the beats after a late TLAST, where the interface note gives 3 (s_apr). In a copy of the testbench top that changes the wait code a STATUS read returns, every check of ``iter_status_apr_held`` and the second check of ``iter_status_apr_drop`` failed on a planted fault (3 read as 0).

``iter_status_held_apr_waiting`` passes on the full and nolr builds at seed 1 (``make run-top_BUILD_iter_status_held_apr_waiting``). The sink holds m_llr from the start of each phase, and the decoder model sends nothing until the store job has left m_llr, so ``s_apr_tready`` rises with ``s_apr_tvalid`` low once the rescore job is handed to the a priori side. That happens only after its store job has written its last entry, so the oldest job has taken all its input by then. Every read in that state gave 5, and once the jobs ahead of the rescore job had left, every read gave 3. The test was run on copies of the testbench top outside the repository that change the wait code a STATUS read returns while ``s_apr_tready`` is high and ``s_apr_tvalid`` low. With 5 read as 3 (the a priori side preferred over the held m_llr) both builds failed on every read of the first phase's held step, and with 3 read as 5 the full build failed on every read after m_llr was released. ``iter_status_held`` also failed on the first fault, but not at its held step. Its poll read 5 at cycle 3,922, when the ports no longer showed the a priori side waiting, and the test then stopped at its wait for 3. The holds are checked at every edge of each read, and ``iter_status_apr_held``, ``iter_status_apr_stalled`` and ``iter_status_apr_drop`` pass with that check on both builds.

``counters_framing`` passes on all three builds at 5c001bb (``make run-top_BUILD_counters_framing``). CNT_RE_IN counts the erasures of an early s_re TLAST as the interface note states, a lone first beat included, and none of the beats that a late TLAST drops. On the full and nolr builds it also counts no RE of a rescore job whose s_apr packet ended early. In a copy of the case's host script that expects CNT_RE_IN without the erasures, the full build failed on the first read of the counter.

These are not checked at the top level:

* counters wrapping past 2^32, which ``unit_regs`` checks with the counter register forced near its limit;
* an ERROR event in the cycle of the write that clears it, which ``unit_regs`` checks, and a context released and claimed in neighbouring cycles, because no test aims at those cycles;
* a push rejected in the cycle of an ERROR clear. The register file takes one write at a time. In a trial of ``unit_regs`` at 56e61b3 that was not kept, a clear presented before the push's response was taken two edges after the push, and both the rejection and the clear changed ERROR one edge after their write was taken, so the two cannot meet at the ports;
* how many REs of later jobs s_re takes beyond 64 while a rescore job waits, because the interface note bounds only the detected REs. In probes of the full build at 56e61b3, a hold until 65 REs ended and holds until 68 and 72 REs stalled;
* the latencies of different jobs against each other while s_re has gaps. ``latency_configs_gaps`` holds each RE to 224 cycles and prints the figures, but the wait of an RE in RE ingress then depends on when it arrives, so only ``latency_configs``, with REs back to back, compares jobs;
* heavy random backpressure on the builds without reduction or without the iterative pass beyond ``layers_back_to_back_backpressure`` and ``credits_full``.

Context readback
----------------

The model lays out a readback image of every context it prepares (``dv/model/tgl_model/readback.py``): the words of fields 0 to 5 as the register table of the interface note places them, with the values of the numerics note taken from the model's own final context, and 23 words that the table does not list (the first word past each field, word 4095 of each field, words 1 and 4095 of field 15, and word 0 of fields 6 to 14). Without the reduction the image holds the identity for ``T`` and ``T^-1`` and 0 for the status, as the interface note states, whatever the model's context holds. Words inside a field's layout that hold no value (``nr[i][l]`` for ``i >= l``, words 3 to 15 of field 2) and unlisted words are expected as 0, and so are the unused bits of every word, with no sign extension. ``dv/model/tests/test_readback.py`` decodes the image back into the context, checks ``T T^-1 = I`` from the words alone and places every status flag.

A case asks for readback in a ``readback`` list of its phase, and the model turns it into host commands (``dv/tb/tb_readback.svh`` runs them):

* after every push the host reads ``JOB_LAST`` and keeps the slot of the job's tag, which is the owner that ``CTX_STATE`` must show, also once the context is FREE again. A context never owned since reset must show slot 0;
* s_ch and s_re can be held after a given beat of the phase and released later, so contexts stay READY, or stay unclaimed, while they are read, and s_apr after a given RE of a rescore job;
* an image step waits for READY, checks ``CTX_STATE`` and field 15 (state 2 and the owner slot), then writes ``CTX_ADDR`` and reads ``CTX_DATA`` for each of the 840 words of the image. Once the status word is read, ``T`` and ``T^-1`` from fields 2 and 4 must lie within ``[-32767, 32767]``, be the identity past the job's levels and give ``T T^-1 = I``;
* in ``lll_word_limits`` and the directed reduction tests, the testbench also checks the size and Lovasz conditions on every imaged context, with the exemptions of the numerics note (Checkers), on R recovered from the words read. It takes CAP, OVERFLOW and DEGENERATE from the status and the singular verdict of the reduction monitor, and a context without a verdict fails. ``lll_word_limits`` also fails on OVERFLOW, and the last three directed tests on CAP, OVERFLOW or a singular verdict. Each diagonal entry is every code whose ``recip`` and ``r2`` give the words read, and each entry above it every integer whose ``nr`` gives the word read. A condition fails only if it fails for every R in those ranges, which are one code wide for a diagonal below 2.0. The derivation is written in ``dv/tb/tb_readback.svh``;
* a watch step polls ``CTX_STATE`` through BUSY and READY of the old owner, FREE, and BUSY and READY of the new one. States may be skipped but never reversed, and the new owner's BUSY must be seen. On every poll that finds it BUSY the host reads one word of each field, field 15, and eight words of a reference context in the other bank;
* a status step waits until a named job has left m_llr, holds or releases m_llr, or polls STATUS until the oldest job waits on a named stream or a context, and when the script holds that wait, three more reads 20 cycles apart must agree (``status_waits``). While m_llr is held, a read of 5 must find a beat presented on m_llr. A status step that names holds (a beat held on m_llr, s_apr stopped at its hold, an s_apr beat presented and not taken, or ``s_apr_tready`` high with no beat presented) first waits until they are in effect, and then four reads 20 cycles apart must each give the code, with the holds in effect at every edge from the start of each read to its data (``iter_status_apr_held``, ``iter_status_held_apr_waiting``);
* a race step writes ``CTX_ADDR`` while a ``CTX_DATA`` read is presented, with the write three, two and one cycles ahead, in the same cycle and a cycle behind. The write must apply to the read exactly when its BVALID rose at or before the read's AR handshake;
* after the phase every context it used must read FREE.

Every read of ``CTX_DATA`` and ``CTX_STATE`` made this way must raise RVALID within 64 cycles of its AR handshake and answer OKAY. The testbench prints the longest time and a histogram.

A BUSY or FREE context returns whatever the store holds. The words of a BUSY context other than field 15 are read for their response and fetch time only, and no test reads the data of a FREE context.

Formal proofs
-------------

``make formal`` runs nine proofs of the formal tool (tools/README.rst) on the product's own RTL, with reduced size parameters set in each harness: ``RE_CREDITS_P = 4``, ``RUN_RES_P = 4``, ``LOAD_LEAD_P = 4`` (2 in the order proof), ``JOB_DEPTH_P = 4``, two PRB runs, two rescore jobs and four PRBs per bank. A job of the ingress harness has one or two PRBs and one or two symbols (4 to 16 REs), and a job of the order harness has one PRB and one symbol (4 REs). Every job takes its own layer count (1 to 8) and modulation.

==================  ===============================================  ===========================
Proof               Properties                                       Kind
==================  ===============================================  ===========================
egress              every RE leaves once and in order with its       k-induction, depth 12
                    framing, credits, progress and drain within
                    their bounds
ingress_iter        store hold, wrapped-window overlap, rescore      k-induction, depth 12
                    hand-over with the store mark
job_table           push order, count, client windows, no entry      PDR
                    freed before every client took it
ingress_re          RE lanes, pacing, load lead, credits             PDR
ingress_re_iter     the same with the iterative pass                 PDR
ctx_state           a context is claimed only when FREE, made READY  PDR
                    only by its owner and freed only by its owner
order               credits, m_llr in admission order with the       k-induction, depth 3
                    tag, TLAST and TKEEP of its job
ingress_order       job order, RE numbering, layer count and         k-induction, depth 6
                    modulation through admission
ingress_order_iter  the same with the iterative pass                 k-induction, depth 6
==================  ===============================================  ===========================

The k-induction harnesses tie every pipeline place to a reference queue, and those invariants name signals inside the units and exist only in the proofs. The harnesses are smaller than the product in two more ways. The ingress_iter proof holds two rescore jobs where the product holds four. The order proof stands in a two-cycle delay line for rotation, tree search and LLR unit, whose own timing contract is asserted only in simulation, and its egress has no iterative pass. Every other property is also a concurrent assertion bound into every simulation (``formal/*_sva.sv``). ``make formal-mutants`` plants a fault for each proof in a copy of the RTL and requires every proof to fail on its fault.

The three ordering proofs are unbounded, so at these sizes they hold across any number of jobs back to back, whatever their layer counts. The harness lists each job when it is first offered and follows one cursor (job, RE index) along every place an RE or run can sit, in RE order:

* the offered job and the run generator, whose run count so far must match the PRB and symbol counters left;
* the queued runs, each with a shadow of its job and run number kept by the harness, because a run carries neither;
* the binder's RE index and subcarrier, the RE FIFO and the admitted RE;
* in the order proof, the admitted REs not yet out, with the detection pipeline, the egress input register, the result buffer, the read in flight, the hold register and the output register each tied to its admission slot, as in the egress proof.

Each place must hold the fields of its reference job and continue the cursor where the place before it ended. The job count between m_llr and the job port stays within the harness's list (four jobs in the ingress harness, eight in the order harness, where the induction step found four too few), and the credits plus the admitted REs not yet out equal ``RE_CREDITS_P``.

The walk from the job port to admission is written once, in ``formal/tgl_ingress_links.sv``, and both harnesses instantiate it. That module reaches RE ingress by hierarchical names through the instance ``u_ingress``, so each harness must give RE ingress that name.

The cover tasks show two jobs of different layer counts meeting in the pipe:

==================  ==========================================================  =====
Proof               Cover                                                       Step
==================  ==========================================================  =====
ingress_order       first RE of a job admitted ``RE_CYCLES`` after the last RE  26
                    of a job with another layer count
ingress_order       last RE of a second job whose layer count differs           38
order               last m_llr beat of a job while the next job's first RE,     25
                    with another layer count, is admitted
order               last m_llr beat of a second job whose layer count differs   41
==================  ==========================================================  =====

The ingress_order_iter proof reaches the same steps as ingress_order. The cover depths are 40 for the ingress proofs and 44 for the order proof. The base cases of the prove tasks are only 6 and 3 cycles deep, so each of the three also has a ``bmc`` task to the cover depth, which ``make formal-mutants`` runs to get the planted fault's counterexample. The cover and bmc tasks leave the invariants out (``INDUCTION = 0``), which only shortens their runs.

The six proofs that read the ingress harness or ``tgl_ingress_links`` were run at 495f8ca with ``make formal-NAME``, at most two side by side on a loaded machine, and ``make formal-mutants`` ran at the same commit. Every task passed and every cover was reached at the steps above:

==================  =======================  ======
Proof               Result                   Time
==================  =======================  ======
order               prove PASS, cover PASS   390 s
ingress_order       prove PASS, cover PASS   197 s
ingress_order_iter  prove PASS, cover PASS   143 s
ingress_iter        prove PASS, cover PASS   119 s
ingress_re          prove PASS, cover PASS   26 s
ingress_re_iter     prove PASS, cover PASS   94 s
==================  =======================  ======

``make formal-mutants`` failed each of the nine proofs on its planted fault (11 of 11 faults, 987 s). Its bmc tasks leave ``tgl_ingress_links`` out, so no planted fault reaches the shared walk. In copies of the two harnesses with the walk's checks switched off, the induction steps of ingress_order and order fail, so both proofs rest on the walk.

The two proofs that read egress, egress and order, passed their prove and cover tasks at e120b6b, whose egress reports a held beat on m_llr to the register file (``make formal-egress`` in 390 s and ``make formal-order`` in 523 s, one at a time beside simulations on a loaded machine). The other proofs read none of the files that e120b6b changed.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs. Each row is a one-line fault with its id, the tests that must catch it, its file and line, its logic class (control or data), the operator from the fixed list, and the old and new texts. ``make mutants`` (``dv/mutants/run.py``) applies each row to a copy of ``rtl/`` of its own in the build folder, so the product RTL never carries a fault. A row runs in three steps:

1. The row's tests run in their listed order on the copy, and the first one that fails on a check kills the row. A test that does not build, misses its case files, stops on a setup error, reaches the wall-clock limit or fails without a check message does not kill it, and neither does a row whose old text is not on its line.
2. A row that survives its tests runs its equivalence proof from ``dv/mutants/equiv`` when it has one. Only an unbounded proof whose tasks all pass, the cover task included, proves the row equivalent. A passing proof with a bound is reported as bounded and leaves the row a survivor, and a proof that fails, times out or ends undecided leaves the row not killed.
3. A survivor without an unbounded proof is waived when ``dv/mutants/waivers.tsv`` gives its reason, and a known survivor when ``dv/mutants/survivors.tsv`` does. Any other survivor is not killed.

Every row therefore ends in one class:

=================  ============================================  =================================================
Class              Outcome                                       Effect on the run
=================  ============================================  =================================================
killed             a test failed on a check                      none
proved equivalent  an unbounded proof passed                     none
waived             a survivor with a reason in waivers.tsv       none, but the run fails above two in the table
known survivor     a survivor with a reason in survivors.tsv     none, and the README lists it as a known issue
not killed         any other outcome                             the run fails
=================  ============================================  =================================================

Every row that survives its tests needs a test that kills it or an unbounded proof by a tool. At most two rows of the table may be waived (``MUTANT_MAX_WAIVED = 2``). The run also fails on a waiver or known survivor that gives no reason, that names no row of the table, or whose row was killed or proved, so a stale entry cannot stay behind. A fault is never redrawn or rewritten to lose a survivor, and every rewrite is listed below.

The run writes one line per row to ``build/mutants/results.tsv`` (outcome, class, the test that decided it, seconds and the evidence) and prints the counts by class, which it also writes to ``build/mutants/summary.txt``. The first line counts the rows killed, proved equivalent, waived, known survivors and not killed, and the lines after it give the ids of every class but killed. ``make mutants MUTANTS="M08 M43"`` runs only the rows named, and the counts then say how many of the table's rows ran. ``make mutant-proofs`` runs the proofs alone and fails unless every selected proof shows its row equivalent without a bound. ``.ci/run`` runs the whole table whatever the environment selects and prints the counts, and it fails when they are missing. ``dv/mutants/results.tsv`` is the committed copy of a run of the whole table.

Results
~~~~~~~

The whole table ran in the run of ``.ci/run`` at d6069cb (``make mutants`` with 8 jobs, 342 s on a machine shared with layouts), and ``dv/mutants/results.tsv`` is its results file:

=================  =====  ===============================================================
Class              Rows   Rows and evidence
=================  =====  ===============================================================
killed             56     every row but the four below, M08 by ``bank_reuse_short``
                          (full), M37 by ``hard_reset_sweep`` (full) and M43 by
                          ``iter_store_rescore``
proved equivalent  4      M10, M31, M32 and M40, each by its unbounded proof below
waived             0
known survivors    0
not killed         0
=================  =====  ===============================================================

Every kill is a failed check of the testbench or of a checker bound into the RTL. One of them, M17, is the testbench's cycle watchdog (no transfer for 20,000 cycles), and none is a build error or a wall-clock limit.

Proofs
~~~~~~

The proof scripts in ``dv/mutants/equiv`` run in yosys and sby on the product RTL and the mutated copy, and the first line of each says whether it is bounded or unbounded.

* M31 lets stage 3 of the reduction loop keep its valid bit through a flush. The stage-5 and rotation registers that steer the loop are cut to shared free inputs (the Lovasz terms, the overflow, singular and zero-pair flags, the range flag of a rotated row and the saturation of a rotated d), and the proof takes two steps with abc pdr. The first proves on the original loop that stage 2 is empty at every flush, and the second, a miter that assumes this, proves every port and every register of the two copies equal from any common state, and stage 3's valid bit equal outside reset. It holds for resets of at least two cycles, and it assumes the loop's input rules from the engine, which are asserted only in simulation. ``clean_end`` and ``clean_overflow`` are left free, because a clean-up starts only with the pipeline empty. The cover task reaches a flush with stage 3 valid after a swap and after a clean-up. The copies of mu carry a keep attribute for synthesis, which the script removes before the datapath is pruned, because no control decision reads them. The proof is unbounded, and ``make mutant-proofs MUTANTS=M31`` passed in 17 s on the RTL of 97e0c4b and in 19 s on the RTL of 25f0d40. With the copies kept, abc pdr had not passed the miter's first frame after a minute, and the row ended not proved in a run of the whole table. On scratch copies the miter fails with stage 2 or stage 4 kept through a flush, with a clean-up that ends in the done state and with a saturated d left unmarked.
* M32 selects past the end of the inverse square root's valid pipe. A state-matched proof of ``tgl_invsqrt`` matches every register by name and proves each next state and output equal by induction, which is unbounded.
* M37 keeps a tree-load flag of the context store out of reset. A miter of the whole store, with its RAMs left empty and the tree read schedule a shared free input, proves the tree-load valid bits equal outside reset by k-induction of depth 4, for resets of at least two cycles. That a cache level written during a reset is reloaded before any RE reads it is argued in the proof file, not proved. The row is killed before its proof runs, because ``hard_reset_sweep`` makes the context store's checker report a tree level loaded without a trigger at two of its resets, when a tree read is in flight as rst_n falls. No output beat differs there, which fits the proof.
* M40 gives the start flag of the QR boundary a reset value of 1. The fault adds one boundary operation of stage 0 without a valid token in the first cycle after a reset, and the stage-0 start 15 cycles later writes every direction register it touched again before a valid cell reads one. A miter of the whole QR array, with the CORDIC engines empty and the boundary directions cut to free values (shared by the two copies for an operation with a valid token and separate otherwise), proves the cell tags and directions and the control outputs equal by induction of depth 1 (smtbmc with yices), for resets of one cycle or more. An invariant is proved with them: the phase, the row tokens and the boundary starts follow from the cycles since reset, every valid cell operation finds the valid boundary operation of its row a fixed number of positions ahead, and every direction register group whose last writer had a valid token holds the same value in both copies. That the cut directions stand for the empty engines is argued in the harness, not proved. The cover task reaches the extra start of the faulty copy and a valid stage-0 cell read. The harness follows the reset registers of the array, starts its checks two cycles after the first reset and observes the lag registers of the internal units. ``make mutant-proofs MUTANTS=M40`` passed in 159 s at 14c1788, where each unit is wired only to the words its schedule reads. On scratch copies the proof ends undecided with start_busy also forced to 1 outside reset, and a 22-cycle BMC of the miter fails at step 17 with the stage-0 negate write forced to 0.
* M10 gives ``pend_ready`` of RE ingress a reset value of 1. A miter of ``tgl_ingress_re`` with the FIFO depth of ``tgl_ingress`` compares every port and every register that both copies hold, and ``pend_ready`` only while ``pend_valid`` is set, because ``trigger_go`` reads it only then. k-induction of depth 2 (smtbmc with bitwuzla) proves it for ``ITER_EN`` 1 and 0 from any common state, with both resets and every data input free in every cycle, so no reset length is assumed and nothing is cut. The cover task reaches a cycle after a reset in which the copies' ``pend_ready`` differ and a later trigger in both. ``make mutant-proofs MUTANTS=M10`` passed in 27 s at d627302. On scratch copies the proof fails in its base case on the fault of M09 and on ``pend_ready`` held at 1 outside reset as well. ``waivers.tsv`` holds no row.

We also ran eqy on the RTL of 8672fb4 with the product RTL as gold and the mutated copy as gate, both read with read_slang and matched by name. On M32 the sat strategy (depth 5) proved all 24 partitions of ``tgl_invsqrt`` in 23 s, and the sby strategy alone (k-induction of depth 4, smtbmc with bitwuzla) proved them in 24 s. The mutant flow runs no eqy configuration, so ``M32.ys``, which proves the two copies equal from any common state, stays the row's proof, and the eqy runs are recorded here only. On scratch copies sby fails a valid pipe reset to ones, and neither strategy passes a pipe one stage short. On M10 (``ITER_EN`` 1, sat at depth 5, then sby at depth 2) eqy cut RE ingress into 10,676 partitions and reached the 15-minute limit with 2,668 proved and none failed. Matching by name makes ``pend_ready`` a compared point, and sby, run on that partition of the eqy run, fails it at step 1 of the base case, because the fault changes the register and is hidden only at the ports. sat had passed the same partition by induction, so the sat strategy is kept out of every proof. On M31 (sby at depth 4) eqy cut the loop into 9,060 partitions and reached a 10-minute limit with 1,010 proved, none failed, and the partitions of ``s3_valid`` not yet run. No row but M32 was proved, so the SymbiYosys miters of M10 and M31 stand, which let the faulty register differ where nothing reads it. M37 and M40 were not run with eqy. The equivalence checker's attempt on M10 and M32 is noted in ``tools/README.rst``.

History of the table
~~~~~~~~~~~~~~~~~~~~

The rows were drawn in five steps. ``dv/mutants/draw.py`` only appends rows, each with the id after the highest in the table, and no draw has replaced a row in place.

=======  ==============  ==============================================================================
Commit   Rows            Drawn from
=======  ==============  ==============================================================================
0f915d0  M01 to M30      the units written then, 15 control and 15 data lines at random, before any run
cbf2bd6  M31 to M42      the reduction, the bounds and the units whose RTL had been rewritten
a14985d  M43 to M47      the iterative pass and egress
b1b6418  M48 and M49     the iterative pass
98683eb  M50 to M65      every candidate line of the STATUS wait code at 9e1ff3d
=======  ==============  ==============================================================================

Four faults were rewritten. When the rescoring fold of ef982cd turned the stage-1 valid of ``tgl_iter_rescore.sv`` into a wire, M48 moved from the reset of ``s1_valid`` to the reset of ``s1_first``, the first-cycle flag that replaced it, with the same operator (zero-to-one). M48 was killed on the old statement (results committed at 5f018f7) and on the new one (86bec5d).

When the wait and seq outputs of ingress and egress were given registers in 6172469, ``oldest_leaves`` and ``oldest_rescore`` of ``tgl_regs.sv`` became registers one cycle late, and ``llr_held`` of ``tgl_egress.sv`` a register. M50, M51 and M63 moved from the three assignments to the register updates that replaced them, each with its operator on the same expression. All sixteen rows M50 to M65 were killed at 6172469 (``make mutants MUTANTS="M50 ... M65" MUTANT_JOBS=2``, 288 s on a shared machine), M50 by ``unit_regs``, M51 by ``iter_status_held`` and M63 by ``status_waits``.

When the QR array's row register was dropped in 75c63b5, so that a row goes straight into the row registers when it is taken, the count of ``tgl_qrd.sv`` moved from ``if (accept) row_count <= row_count + 1'b1;`` to ``if (take) row_count <= row_count + 1'b1;``. M11 moved with it, with the same operator (plus-to-minus), and ``make mutants`` kills it by ``unit_qrd`` (``MUTANTS=M11`` at 75c63b5).

The old and new texts of every other row are those of its draw.

Five rows changed their tests after their draw. M15 and M19 gained ``top_throughput_full`` and ``top_status_wait`` in 1fea3be and were killed by them. M45 survived ``top_iter_store_rescore`` and took in its place at b1b6418 ``top_iter_wide_penalty``, the case of large metric differences added in 427570a, which has killed it in every committed run from b1b6418 on. M37 gained ``top_full_hard_reset_sweep`` and M08 the two ``hard_reset_sweep_dense`` tests of the builds with reduction when those tests were written.

The waivers of M08 and M10 in ``waivers.tsv`` at 1fea3be are not the reasons that the run wrote into ``results.tsv`` in the same commit, so both were reworded between the run and the commit. The run's reason for M10 said that the waiver rested on the tests alone and should be revisited with a sequential proof, and the committed one argues that the fault cannot reach an output. M10 stayed waived on that argument, with no proof, up to a7cec1f, and its unbounded proof (Proofs) took the waiver's place. M08's reason was dropped in 761f3c2, after its row had left the table.

The proof of M40 up to dc31684 was a bmc to 36 cycles from reset whose bound was argued, and the results files committed from 5f018f7 to a7cec1f list the row as equivalent on that bounded run.

Every other change of a row is a move of its line with its texts unchanged. The moves came from the re-anchor mode of ``draw.py`` (cbf2bd6, removed in 6111f02), from the RTL commits that moved the lines, and from ``make reanchor`` from 6111f02 on.

These rows left the table for ``dv/mutants/retired.tsv``:

=====  =======  ===============  ========================================================================
Row    Left at  Reason given     Cause
=====  =======  ===============  ========================================================================
M03    cbf2bd6  line gone        4e926b6 rewrote the statement with the back-transform of the LLR unit.
M08    cbf2bd6  text on 4 lines  The text still stood four times in ``tgl_ctx_sched.sv``. ``llr_read``,
                                 whose reset it mutated, had become a wire in b1c1a46, and the fourth
                                 occurrence resets the LLR load that took over its job. M08 was waived.
M13    cbf2bd6  line gone        5ecbccb rewrote the beat index of the QR output.
M15    cbf2bd6  line gone        b1c1a46 rewrote the preparation advance of the context write side.
M26    cbf2bd6  text on 2 lines  The statement, the return of ``sat_center`` in ``tgl_rot.sv``, is
                                 unchanged and still stands twice in that file.
M27    cbf2bd6  line gone        b1c1a46 rewrote the rounding of the context write side.
M28    cbf2bd6  line gone        f7cbc37 rewrote the packing of egress for the rescored path. M47,
                                 drawn later, holds the same fault on the new statement.
M43    b1b6418  line gone        83516ac moved the entry queue of the iterative pass onto the common
                                 FIFO. The row had never run.
M19    e120b6b  line gone        e120b6b removed the seq compare of ingress for the new wait code.
M57    1080d26  line gone        The wait-code fix of 0a6629b rewrote the line, and the merge retired it.
M64    1080d26  line gone        The same fix rewrote the ``waiting`` output of the a priori side.
=====  =======  ===============  ========================================================================

Every row that left had been killed in each committed run before it left, except M08, which was waived, and M43, which never ran. The re-anchor mode of ``draw.py`` retired M08 and M26 because their texts stood on several lines, not because they were gone, and M08's retirement took a waived survivor out of the table with neither a test nor a proof.

Seven of these rows are back in the table with their ids, each with its operator on the line that now does its job:

=====  ==================================  ==========================================================================
Row    Line now                            Fault now
=====  ==================================  ==========================================================================
M08    ``tgl_ctx_sched.sv`` 220            the same text, on the reset of the LLR load (``llr_loading``, ``llr_beat``),
                                           from which ``llr_read`` comes. dp_reset is low while rst_n is low, so
                                           the fault also leaves a load running through a hard reset
M43    ``tgl_fifo.sv`` 42                  the read pointer advances by 0, on the common FIFO that has held the entry
                                           queue since 83516ac. The line serves every FIFO instance of the design
M03    ``tgl_llr.sv`` 373                  ``tag[BEST_STAGE+1].beat`` for ``tag[BEST_STAGE].beat``, where the row had
                                           stage 6 for stage 5
M13    ``tgl_qrd.sv`` 445                  the beat index one lower, where the row had ``MAX_LAYERS + 2`` for
                                           ``MAX_LAYERS + 1``
M26    ``tgl_rot.sv`` 69                   the same text, on the same statement
M57    ``tgl_regs.sv`` 371                 ``||`` for the first ``&&``, on the line without its ``apr_open`` term
M64    ``tgl_ingress_apr.sv`` 200          ``s_apr_tvalid`` for ``!s_apr_tvalid``, on the rewritten ``waiting``
=====  ==================================  ==========================================================================

M08 passes the reset tests named in Resets in a case, because its fault shows only when a hard reset of the minimum length starts within a few cycles after the scheduler begins a five-beat LLR load of a build with reduction. ``hard_reset_sweep_dense`` was written for that window and kills it. M43 is killed by ``top_iter_store_rescore``. M15, M19, M27 and M28 stay retired: the preparation advance of M15 is two statements, the seq compare of M19 is gone, the rounding of M27 is a case of the QR unit's real entries, and M47 holds the fault of M28 on its new statement.

The wait code of STATUS was added after the random draws, so its rows M50 to M65 are not sampled. At 9e1ff3d they took every line of that logic on which an operator of the fixed list applies, and ``draw.py`` picked the operator of each line with the table's seed, as in a random draw. The lines are those of the wait status block of ``tgl_regs.sv`` (the oldest job's seq and rescore count, the open tests of the three sides and the choice of the code), the count of ended rescore jobs in ``tgl_ingress.sv``, the ``waiting`` and ``job_end`` outputs of ``tgl_ingress_apr.sv`` and ``llr_held`` in ``tgl_egress.sv``. The rows were drawn with::

   python3 dv/mutants/draw.py \
     --lines rtl/tgl_regs.sv:344-382,rtl/tgl_regs.sv:485-487,rtl/tgl_ingress.sv:164-183,rtl/tgl_ingress_apr.sv:199-200,rtl/tgl_egress.sv:413 \
     --tests top_status_wait,top_status_waits,top_iter_status_held,top_iter_status_wait,top_iter_status_second

Each row runs its unit's own test and then the top-level tests that read the wait code. The line numbers are those of commit 9e1ff3d. Four rows survived the first run. Three are faults in the counts of rescore jobs (M60 to M62), which only a second rescore job can show, and M63 reports m_llr as held whenever its ready is low, with or without a beat. ``iter_status_second`` and the m_llr check of the status step were added for them, and all sixteen rows are killed at 98683eb (``make mutants MUTANTS="M50 ... M65" MUTANT_JOBS=1``, 641 s), on the wait code before the fix of 0a6629b. That fix rewrote the lines of M57 and M64, which left the table in the merge 1080d26 and are back on the rewritten lines, and the other fourteen moved with their statements.

Anchors
-------

A mutant row names its file, line and old text, and the coverage lists name files and lines. When RTL lines move, after a merge or after ``make format``, the anchors are moved with::

   make reanchor REANCHOR_BASE=<revision at which every anchor held>

The base defaults to ``HEAD``, which is right when the working tree holds only the formatter's changes, for example after a committed merge. The step finds every statement by its code without comments and whitespace, so a re-wrapped statement is followed to its new line. A mutant row is re-anchored to the line that holds its edit, with old and new texts in the new spacing. A text that occurs several times in a file keeps its rank among the occurrences it had at the base, and a reference that did not hold at the base is placed only where its text is unique.

Any reference that cannot be placed stops the step before it writes a file, for example a mutant row whose text is gone from every RTL file, an ambiguous row, a row whose text moved to another file, or an exclusion whose code is gone. The step never retires a row. A row whose line was rewritten is placed by hand on the line that does its job after the rewrite, with its id kept, and the rewrite is added to the history of the table (Mutants). ``make anchors-check`` runs the same search and fails if any anchor would move or cannot be placed.

Coverage
--------

``make coverage`` runs the unit tests and a set of top-level tests of each shipped build (``dv/coverage/coverage.mk`` lists them) in the coverage simulator from a random start state, merges the counts and writes ``build/coverage/all/report.txt``: line and branch coverage per RTL file and per build, and the count of every cover point. It fails below 90 % of the lines or branches, on a cover point never hit, on a failed run, and on an exclusion or a known miss that no longer matches. Exclusions (``dv/coverage/exclusions.txt``) each carry a reason: the constant functions that only set parameters, back-to-back reads of memories whose schedule spaces their reads, and cover points that the RTL cannot reach at the top level, each with the argument from the RTL. Cover points that no run reaches yet are listed with reasons in ``dv/coverage/known_misses.txt`` and reported without failing. A coverage run restricted to a few top-level tests of one build is::

    make coverage-report COV_UNITS= COV_BUILDS=full COV_GROUPS=full COV_PARTIAL=1 \
      COV_TOP_TESTS_full="prep_loaded credits_full" COV_REPORT_DIR=build/coverage/some_tests

Cover points
------------

* Job parameters: layers 1 to 8, each modulation, K 1 to 8, and port counts in three ranges (a covergroup of the testbench).
* m_llr held for 10 cycles, a two-beat RE, and a closing beat after a soft reset (port checker).
* Erasures and a trigger in the cycle a run starts (ingress checker), and window entries with the error mark alone (iterative pass checker).
* Rescored REs issued two cycles apart, and an a priori response held while the rescore pipeline works on the second half of an RE (iterative pass checker).
* RAM accesses of each kind on every instance whose owner can issue them (RAM checker).
* A rescore job pushed in the cycle the head job pops (FIFO checker on the rescore job FIFO), reached by ``iter_push_on_pop``. The case reaches that cycle through the random s_apr gaps of the testbench, which put the push on the pop 3 times in its 40 groups in the coverage run at seed 1. Another seed or a change of the rescore timing can move every group off that cycle, and the report would then fail on the point.
* A reduction that ends both capped and degenerate (reduction checker), reached in ``unit_lll`` and by ``lll_cap_degenerate``.
* A clean-up, a clean-up that drops a group, a swap with a scaled Givens pair and a swap that saturates ``d`` (reduction checker). ``unit_lll`` requires each of these events among its timed contexts.

The excluded cover points of the bounds, reduction and ingress checkers are disabled in reset, so their arguments cover the reset cycles as well. The RAM checker has no reset input.

Gate-level simulation
---------------------

``make gls`` runs the whole synthesized netlist of a build from unknown values through a two-cycle reset, checks that every control output is low in reset and known after it, and then passes ``single_layer_qpsk`` with all 72 LLR beats equal to the model. The netlist runs without timing, and it is the synthesized netlist, not a routed one. The RTL's bound checkers, the reduction monitor, the preparation timer and the monitor of the context store's write holds cannot see into a netlist and are left out. ``syn/gls/netlist_tb.py`` removes the last three from a copy of the testbench by pattern, with the blocks that read the removed reduction monitor through the design (the hand-over of its singular verdicts). No test on a netlist reads a context back, so the readback check never asks for a verdict there.

Not covered
-----------

* ``lll_reset_prep`` resets while a context is in preparation, but does not aim the reset at the reduction's loop or at the QR array in particular.
* No test requires the notes of ``+lll_word_limits``. A test under the plusarg passes whether or not the monitor and the checker note a context, so in ``lll_format_limit`` only the log shows that the RTL reached the limit. What the test does require is its image, OVERFLOW without CAP and R as the model leaves it, and its marked REs.
* ``hard_reset_sweep`` and ``hard_reset_sweep_dense`` reset at every cycle only over the 80 cycles before and the 64 cycles after the first m_llr beat of a phase, and 23 cycles apart before that. Their phases repeat one set of three detect jobs on fixed channels, so no cut meets a store or rescore job, a job of more than one PRB or a reduction that runs longer than those channels need. The dense window is placed where the fault of mutant row M08 shows, which ``hard_reset_sweep`` misses, and it kills M08 at 4 of its 80 cuts (712, 718, 723 and 732 cycles after the first s_ch beat), so a change of the preparation timing can move the LLR load out of the window.
* Metric differences from 2^20 to 2^24 below the rescoring cut, which no case reaches, so bits 20 to 23 of the difference in that multiply are not checked. A search of the model over single-layer channels on 16 ports at the ends of the input ranges (samples at 15.9, channel entries from 0.25 to 15.9, sigma^2 from 0.05 to 3.99, every modulation) and over cap-heavy and Rayleigh channels of 2 to 8 layers found no difference above 572,674 (2^19.1, the figure that ``iter_wide_penalty`` reaches). The word lengths alone allow larger ones, since a saturated SIC center can drive one level's increment to the 24-bit limit of the metric, so the bits are not shown dead either. A bound below 2^20 would have to come from the list selection and the channel geometry, and none was derived.
* The write-hold bound of the context store (32 cycles per context). ``prep_loaded`` prepares every context while the other bank is loaded and reaches 2 cycles per context and 1 per beat (``make test`` at 31f704d), because the design sends a context's prep beats back to back. The bound rests on the argument in the design note and on the assertion of ``tgl_ctx_check``.
* A datapath reset in mid-stream inside the tree unit's own testbench (it is exercised at the top level by the soft reset tests).
* No readback reaches the 64-cycle fetch limit. The longest read during detection took 7 cycles in both ``top_nolr_ctx_readback_loads`` and ``top_full_ctx_readback_loads`` (``make test``, seed 1, commit d6069cb), so the limit is checked but its worst case is not provoked.
