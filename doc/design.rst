Design
======

Tangelo-MIMO is built as two pipelines that meet in a context store. Context preparation turns one channel matrix per PRB and DMRS occasion into a context: the sorted, MMSE-extended QR of the channel, the displacement of the shifted and scaled lattice, and the derived fields every consumer needs. The RE path rotates each received vector with its context, searches the real-valued tree with a K-best search, and turns the candidate list into max-log LLRs. Everything runs on one clock of 368.64 MHz, and the RE path accepts one RE every 4 cycles whatever the job parameters.

This note describes the build without lattice reduction and without the iterative pass (``LR_EN = 0``, ``ITER_EN = 0``). The reduction units, the bounds unit and the candidate window are not part of this release (see the known issues in the README).

Units
-----

.. code-block:: text

   s_ch --> tgl_ingress (channel) --> tgl_qrd --> tgl_ctx (write)
                                                     |  Q1^H, displacement, 1/R_ii
                                                     |  normalized columns, R_ll^2, bounds
                                                     |  permutation, sigma^2, 1/sigma^2
   s_re --> tgl_ingress (RE) --> tgl_rot --> tgl_kbest --> tgl_llr --> tgl_egress --> m_llr
   AXI4-Lite <--> tgl_regs (registers, job table, soft reset sequence, readback)

===========  ==================================================================================
Unit         Function
===========  ==================================================================================
tgl_regs     AXI4-Lite registers, descriptor validation, the 512-entry job table in one RAM with a
             read-ahead window per client, status, counters, interrupt, soft reset sequence
tgl_ingress  RE side: two-beat assembly, binding of REs to jobs and PRB runs by count, framing
             recovery, load triggers and admission. Channel side: context claim, framing recovery,
             column norms, stable sort, sigma and 1/sigma^2
tgl_qrd      sorted, MMSE-extended complex QR on a folded CORDIC systolic array, displacement and
             diagonal reciprocals
tgl_ctx      context states and owners, field memories by consumer, write-side normalization,
             just-in-time consumer loads, readback
tgl_rot      Q1^H y, constellation scaling, half displacement and the initial SIC centers
tgl_kbest    two lanes of 16 level stages with Schnorr-Euchner enumeration and a K-way merge,
             and the rejoin of the lanes
tgl_llr      bias-corrected metrics, Gray labels, per-bit minima, scaling and clamping, context
             release
tgl_egress   result buffer, layer order restore, packing onto m_llr, soft reset drain
===========  ==================================================================================

Units talk through SystemVerilog interfaces with modports (``rtl/tgl_*_if.sv``). Widths, formats and the RE path timing contract are in ``rtl/tgl_pkg.sv``.

Jobs and the job table
----------------------

The job table holds 512 descriptors in a single-port RAM. Three clients walk it with their own pointers: the channel side, the RE side and egress. Each client sees a window of two descriptors read ahead, so a unit starts the next job without a bubble. Only the egress pointer frees entries, so a job stays in the table until its last beat has left. The depth lets the channel side run a full occasion of one-PRB jobs ahead of the RE side.

Contexts
--------

A context is held per bank and PRB, 2 x 273 in all. Its state (FREE, BUSY, READY) and owning job slot sit in flops next to the field memories. The channel side claims a FREE context with the header beat of a matrix, the store marks it READY with its last write, and the LLR unit releases every context of a bank owned by a job when that job's last RE leaves it. A context released in a cycle cannot be claimed in the same cycle.

The field memories are split by consumer, so every consumer has its own read port:

=================  ===========================================  =========================
Memory             Content per context                          Shape
=================  ===========================================  =========================
rotation           8 rows of Q1^H, displacement, reciprocals    9 words of 512 bits
tree (4 groups)    per level: normalized column, R_ll^2,        one word per group
                   zmin, zmax
LLR                permutation, sigma^2, 1/sigma^2, error       one word of 65 bits
=================  ===========================================  =========================

Consumers cache two contexts each (current and next run). RE ingress triggers the loads of run m when run m-1 starts, and admits run m no earlier than 48 cycles after the trigger. The store then writes each consumer's entry at a fixed offset from the trigger, chosen so that the entry is never written while a RE of an earlier run on the same entry can still read it. At full rate the trigger of a run coincides with the first RE of the run before, so PRB and job boundaries cost no cycle.

RE path timing
--------------

The RE path never stalls. Every unit has a fixed latency, and the sideband of each RE travels with it.

=====================================================  =========  =======
Step                                                   Budget     Design
=====================================================  =========  =======
last s_re beat to the rotation input                   3          2
rotation, to the root stage                            8          12
tree search: root stage                                6          6
tree search: 15 stages                                 165        165
tree search: drain of the last list and rejoin         9          9
LLR unit                                               12         12
egress, to the last beat of a two-beat RE taken        6          4
total                                                  209        210
=====================================================  =========  =======

The requirement is 224 cycles. Measured end to end at 8 layers, 16 ports, 64-QAM and K = 8, the worst RE takes 223 cycles from its last s_re beat to its last m_llr beat (``make test``, test ``top_latency_resident``). The difference to the table comes from the cycles in which an RE waits for its admission slot.

A tree stage takes its parents one per cycle over an 8-cycle window in ascending metric order. Each parent arrives with the first children's next-level centers already computed, so after the last parent only the square, scale and add of its children and the merge remain. The merge compares all list heads pairwise and retires one survivor per cycle. The per-stage latency of 11 cycles is asserted in the tree checker.

Context preparation timing
--------------------------

================================================  ==========  =========
Step                                              Budget      Design
================================================  ==========  =========
channel ingress, last row beat to the first row   16          12
QR array, first row in to last context beat out   400         395
context write to READY                            64          2
================================================  ==========  =========

The QR array takes a new matrix row every 15 cycles and a new matrix every 240 cycles. The requirement is one matrix every 336 cycles and at most 1,024 cycles from the last channel beat to READY.

QR array
--------

The array follows the triangular systolic structure: 8 boundary cells and 28 internal cells for R, extended by 16 columns that turn the appended identity into Q1^H and one column that carries the displacement. Instead of feeding the eight extension rows sigma I, the array state starts at R = sigma I and at sigma (1 + j) in the displacement column for each used layer. Each boundary cell runs two vectoring CORDICs (the phase of the incoming element, then the Givens angle), and each internal cell three rotations driven by the boundary's direction bits. The 164 cells are folded onto 12 cell units of three CORDIC engines each and a boundary unit of two, 38 engines in all, by a static schedule (``rtl/tgl_qrd_sched_pkg.sv``, generated by ``dv/unit/qrd/gen_sched.py``). The plan called for about 32 engines and a row every 16 cycles. Under the pipelining rule of one multiply or two adds per stage, a 16-cycle row period gives about 409 cycles of latency, so we took 15 cycles and the engines that period needs.

Soft reset
----------

A soft reset runs through drain, reset and flush phases (interface specification, Resets). The datapath units take the reset from ``tgl_ctl_if``. The QR array has no datapath reset port, so its reset input is the AND of ``rst_n`` and the datapath reset.
