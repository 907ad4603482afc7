Verification
============

Expected values come from one bit-true transaction model in Python and NumPy (``dv/model``), written from the interface specification and the numerics note without reading the RTL. The model turns a test case (``dv/tests/cases/*.json``) into the stimulus of the three input streams, the host's register script and the expected m_llr beats. The SystemVerilog testbench (``dv/tb``) plays the stimulus through its plant models and compares every output beat with the model's. Where the RTL and the model disagree, the specification decides which one is fixed.

The testbench runs in the simulator and builds in Verilator. Every top-level test starts from a random two-state state of the design, so nothing relies on initial values, and runs with every assertion of the bound checkers on.

Plant models
------------

* Channel-estimator source on s_ch and RE-demapper source on s_re, with the gaps that a case asks for and random gaps elsewhere.
* Host BFM on AXI4-Lite, which runs the model's register script, checks every response and polls status.
* Sink on m_llr with random backpressure (a ready percentage, bursts and long holds).
* The LDPC-decoder model for a priori LLRs comes with the iterative pass, which is not built.

Checkers
--------

Bound checkers with concurrent assertions sit on every handshake, FIFO and invariant:

* ports: AXI4-Stream and AXI4-Lite rules, nothing accepted and nothing valid while ``rst_n`` is low (``dv/tb/tb_port_checker.sv``);
* jobs: every RE of a job leaves once and in order, each job emits exactly its RE count with TLAST on its last beat, framing errors included (``dv/tb/tb_job_checker.sv``);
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
unit_rotllr      rotation and LLR units against the model on random contexts and lists
unit_regs        the register file through the offsets and fields of ``sw/tgl_regs.h``,
                 validation, a full 512-entry table, clients, soft reset phases, readback
unit_ram         every macro shape of the RAM wrapper against a reference array
model            the model's own tests, including an independent loop implementation
accuracy         bit-true against double precision at BER 1e-3 (quick mode)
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
rank_deficient                         two equal columns
noise_zero                             noise variance zero
center_outside                         SIC centers outside the lattice bounds
shared_bit                             all survivors sharing a bit
single_layer_qpsk                      single-layer QPSK trees
llr_bias                               a sample midway between two levels gives LLR 0
bank_reuse, bank_reuse_short           reuse of a bank back to back, and a one-PRB job between two jobs
re_early_last, re_early_last_split     early TLAST on s_re (missing REs, a lone first beat), then a clean job
re_late_last                           late TLAST on s_re, then a clean job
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
=====================================  ======================================================================

Measurements print ``FIGURE`` lines into the test logs. The README quotes them with the test that measured them.

Cover points
------------

* Job parameters: layers 1 to 8, each modulation, K 1 to 8, and port counts in three ranges (a covergroup of the testbench).
* m_llr held for 10 cycles, a two-beat RE, and a closing beat after a soft reset (port checker).
* Erasures, RE errors without erasure, and a trigger in the cycle a run starts (ingress checker).
* RAM accesses of each kind on every instance (RAM checker).

Not covered
-----------

* Lattice reduction, the bounds from T^-1 and the iterative pass, which are not built.
* Line and branch coverage of the top-level tests (``make coverage`` measures the unit tests only).
* A datapath reset in mid-stream inside the tree unit's own testbench (it is exercised at the top level by the soft reset tests).
