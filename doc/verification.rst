Verification
============

Expected values come from one bit-true transaction model in Python and NumPy (``dv/model``), written from the interface specification and the numerics note without reading the RTL. The model turns a test case (``dv/tests/cases/*.json``) into the stimulus of the three input streams, the host's register script and the expected m_llr beats. The SystemVerilog testbench (``dv/tb``) plays the stimulus through its plant models and compares every output beat with the model's. Where the RTL and the model disagree, the specification decides which one is fixed.

The testbench runs in the simulator and builds in Verilator. Every top-level test starts from a random two-state state of the design, so nothing relies on initial values, and runs with every assertion of the bound checkers on.

Plant models
------------

* Channel-estimator source on s_ch and RE-demapper source on s_re, with the gaps that a case asks for and random gaps elsewhere.
* Host BFM on AXI4-Lite, which runs the model's register script, checks every response and polls status.
* Sink on m_llr with random backpressure (a ready percentage, bursts and long holds).
* LDPC-decoder model on s_apr (``dv/tb/tb_ldpc.svh``). For each rescore job it waits until the sink has taken the last beat of the store job it depends on, then for a decoding delay set per test, and then sends the a priori LLRs that the model generated from the store job's transmitted bits at the reliability the case asks for, with random gaps. It can also hold them until s_re has taken the first beat of a named later job.

Checkers
--------

Bound checkers with concurrent assertions sit on every handshake, FIFO and invariant:

* ports: AXI4-Stream and AXI4-Lite rules, nothing accepted and nothing valid while ``rst_n`` is low (``dv/tb/tb_port_checker.sv``);
* jobs: every RE of a job leaves once and in order, each job emits exactly its RE count with TLAST on its last beat, framing errors included (``dv/tb/tb_job_checker.sv``);
* reduction: on every context of every top-level test in the reduction builds, ``T T^-1 = I`` exactly, ``T`` and ``T^-1`` within their range, R upper triangular with a non-negative diagonal, the size and Lovasz conditions within the numerics note's tolerances unless flagged, the bounds from the rows of ``T^-1``, no row of R or Q wiped by the reduction, and R against ``Q^T Hbar T`` from the sorted channel on the QR input (``dv/tb/tb_prep_monitor.sv``);
* context preparation: every matrix from its last s_ch beat to its context READY, held to 1,024 cycles in tests whose channel source is paced at one matrix per 336 cycles (``dv/tb/tb_prep_timer.sv``), and every write hold of the context store within its per-beat limit and 32 cycles per context (``rtl/tgl_ctx_check.sv``);
* resets: no input or register channel takes a transfer from the second edge of ``rst_n`` low, none between the SOFT_RESET response and flushing, at least 16 cycles with every ready low before flushing, and beats held through a reset taken as specified (``dv/tb/tb_env.svh``);
* iterative pass: window reads only after the store REs listed before them, no store write over an entry still to be read, the queue bounds, one rescored RE out per RE in and in order, and the rescore pipeline's fold (ready low exactly in the cycle after each issue, every result 18 cycles after its issue, results at least two cycles apart) (``rtl/tgl_iter_check.sv``);
* units: the RE path timing contract, the consumer cache read windows, context ownership (claim only FREE, READY only from BUSY, release only the owner's), the tree's per-stage latency and its K-smallest survivors, the QR interval and latency, the egress stream rules and credits (``rtl/*_check.sv``).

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
unit_lll         the reduction unit against the model on contexts over every layer count,
                 modulation, sigma^2 from 0 up, caps 0, 1, 16 and 255, cap-heavy, equal-column,
                 zero and overflowing channels, contexts searched for the longest loops, at full
                 rate and back to back, with backpressure, a reset and a datapath reset in
                 mid-traffic, the reduction monitor on every context, and the latency of every
                 timed context required to equal the formula of its events (doc/design.rst),
                 with each event timed at least once and the bound checked against its budget
unit_rotllr      rotation and LLR units against the model on random contexts and lists, the LLR
                 unit with and without reduction and store (random unimodular T)
unit_regs        the register file through the offsets and fields of ``sw/tgl_regs.h``,
                 validation, a full 512-entry table, clients, soft reset phases, readback
unit_ram         every macro shape of the RAM wrapper against a reference array
model            the model's own tests, including an independent loop implementation
accuracy         bit-true against double precision at BER 1e-3 (quick mode), with reduction
rescore_ber      BER after rescoring falls as the a priori reliability rises (quick mode)
===============  ===========================================================================

Top-level tests
---------------

=====================================  ======================================================================
Test                                   Content
=====================================  ======================================================================
regs                                   reset values, access types, SLVERR, W1C, shadows, validation errors
random_mixed_a, random_mixed_b         random jobs over layers, ports, modulations and K with backpressure
random_k_sweep                         K from 1 to 8
layers_back_to_back                    jobs with different layer counts back to back
layers_modulations                     every layer count with every modulation, one PRB each
rank_deficient                         two equal columns
noise_zero                             noise variance zero
center_outside                         SIC centers outside the lattice bounds
shared_bit                             all survivors sharing a bit
single_layer_qpsk                      single-layer QPSK trees
llr_bias                               a sample midway between two levels gives LLR 0
bank_reuse, bank_reuse_short           reuse of a bank back to back, and a one-PRB job between two jobs
re_early_last, re_early_last_split     early TLAST on s_re (missing REs, a lone first beat), then a clean job
re_late_last                           late TLAST on s_re, then a clean job
re_late_last_wide                      late TLAST on s_re with two-beat REs, the error on the job's last beat only
ch_early_last, ch_late_last            early and late TLAST on s_ch, then a clean job
invalid_descriptor                     rejected pushes between valid jobs
hard_reset                             rst_n alone in mid-traffic, accesses in the first cycle after it
soft_reset                             soft reset alone in mid-traffic, accesses after the restart
soft_reset_hold                        soft reset while a beat is held on m_llr, the closing beat
flush_restart                          a stale input beat during the soft reset does not shift the next job
packing_gaps                           one-layer QPSK and 8-layer 64-QAM packing with gaps on s_re
throughput, throughput_full            sustained rate with channels streaming into alternate banks
latency_resident                       latency of every RE with the context resident
``*_backpressure``                     the same case with heavy random backpressure on m_llr
lll_cap                                cap-heavy channels that reach the cap of 16, and a cap of 255, with
                                       CNT_LLL_CAP and the ERROR bits checked
lll_degenerate                         equal columns at sigma^2 = 0 in several layer counts
lll_corner                             the corner cases of the requirements with reduction on
prep_paced                             cap-heavy channels at one matrix per 336 cycles, every context
                                       timed against 1,024 cycles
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
iter_apr_before_store                  a priori LLRs presented while the store job still detects
iter_rate                              rescore rate at 8 layers, 64-QAM, K = 8, s_apr at full rate
iter_wide_penalty                      store and rescore pairs over 1 to 8 layers and every modulation
                                       whose metric differences reach 1,024 and more, with products below
                                       and above the 2^40 cut (the model fails the case if it falls short)
iter_hard_reset_store                  rst_n in the middle of a store job and then of a rescore job
iter_soft_reset_store                  soft reset in the middle of a store and of a rescore with every
                                       input stalled
lll_reset_prep                         rst_n and then a soft reset, each while a cap-heavy context is in
                                       preparation
carrier_slots                          two slots of the full carrier (make throughput-carrier, not in CI)
=====================================  ======================================================================

Each top-level test runs on every shipped build it applies to, under the name ``top_BUILD_TEST`` (``full``, ``nolr`` or ``noiter``). The full build runs all of them but the two carrier and base-throughput runs. The builds without reduction or without the iterative pass run the tests of what they change and a smoke set (``dv/tb/tb.mk`` lists them).

Measurements print ``FIGURE`` lines into the test logs. The README quotes them with the test that measured them.

Formal proofs
-------------

``make formal`` runs nine SymbiYosys proofs on the product's own RTL, with reduced size parameters set in each harness: ``RE_CREDITS_P = 4``, ``RUN_RES_P = 4``, ``LOAD_LEAD_P = 4`` (2 in the order proof), ``JOB_DEPTH_P = 4``, two PRB runs, two rescore jobs and four PRBs per bank.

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
order               result timing and sideband, credits, m_llr in    BMC, depth 26
                    admission order
ingress_order       job order and RE numbering through admission     BMC, depth 26
ingress_order_iter  the same with the iterative pass                 BMC, depth 26
==================  ===============================================  ===========================

The k-induction harnesses tie every pipeline place to a reference queue, and those invariants exist only in the proofs. Every other property is also a concurrent assertion bound into every simulation (``formal/*_sva.sv``). A depth of 26 covers one job from s_re to m_llr. ``make formal-mutants`` plants a fault for each proof in a copy of the RTL and requires every proof to fail on its fault.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of ``rtl/`` and runs the row's test, which must fail. These rows are deliberate test bugs and never touch the product RTL. A row whose test survives is run against its equivalence proof in ``dv/mutants/equiv`` when it has one (``make mutant-proofs`` runs the proofs alone):

* M31, where stage 3 of the reduction loop keeps its valid bit through a flush, is proved equal in two steps with the loop's arithmetic results cut to shared free inputs. PDR proves on the original loop that stage 2 is empty at every flush, and a miter that assumes this proves the outputs equal, for resets of at least two cycles. The loop's input rules from the engine are assumed there and asserted only in simulation.
* M32, an out-of-range part-select of the inverse square root's valid pipe, is proved equal to the original by an induction over the matched registers (unbounded).
* M37, a tree-load flag of the context store kept out of reset, is proved equal by a miter with k-induction, with the RAMs left empty and the load schedule a shared free input, for resets of at least two cycles (the interface's minimum).
* M40, a start flag of the QR boundary reset to 1, is proved equal for the whole QR array by a bounded miter of 36 cycles from reset, with the CORDIC engines empty and the directions free values. The bound is argued in the proof file, not proved.

Rows whose line is rewritten leave the table for ``dv/mutants/retired.tsv``, and later draws add rows. M45, on a partial product of rescoring, is killed by ``top_iter_wide_penalty``. No row is a known survivor today: ``dv/mutants/survivors.tsv`` would list one with its reason, reported without failing. One row is waived with its reason in ``dv/mutants/waivers.tsv``.

Coverage
--------

``make coverage`` runs the unit tests and a set of top-level tests of each shipped build (``dv/coverage/coverage.mk`` lists them) in Verilator from a random start state, merges the counts and writes ``build/coverage/all/report.txt``: line and branch coverage per RTL file and per build, and the count of every cover point. It fails below 90 % of the lines or branches, on a cover point never hit, on a failed run, and on an exclusion or a known miss that no longer matches. Exclusions (``dv/coverage/exclusions.txt``) each carry a reason: the constant functions that only set parameters, and back-to-back reads of memories whose schedule spaces their reads. Cover points that no run reaches yet are listed with reasons in ``dv/coverage/known_misses.txt`` and reported without failing.

Cover points
------------

* Job parameters: layers 1 to 8, each modulation, K 1 to 8, and port counts in three ranges (a covergroup of the testbench).
* m_llr held for 10 cycles, a two-beat RE, and a closing beat after a soft reset (port checker).
* Erasures, RE errors without erasure, and a trigger in the cycle a run starts (ingress checker).
* Rescored REs issued two cycles apart, and an a priori response held while the rescore pipeline works on the second half of an RE (iterative pass checker).
* RAM accesses of each kind on every instance whose owner can issue them (RAM checker).

Not covered
-----------

* ``lll_reset_prep`` resets while a context is in preparation, but does not aim the reset at the reduction's loop or at the QR array in particular.
* Metric differences from 2^20 to 2^24 below the rescoring cut, which the kept lists of the top-level cases do not reach, so bits 20 to 23 of the difference in that multiply are not checked.
* The write-hold bound of the context store is reached only by a source that offers each beat as its bank comes up. The top-level tests hold a beat for at most one cycle.
* A datapath reset in mid-stream inside the tree unit's own testbench (it is exercised at the top level by the soft reset tests).
