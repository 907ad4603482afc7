Design
======

Tangelo-MIMO is built as two pipelines that meet in a context store. Context preparation turns one channel matrix per PRB and DMRS occasion into a context: the sorted, MMSE-extended QR of the channel, the displacement of the shifted and scaled lattice, and the derived fields every consumer needs. The RE path rotates each received vector with its context, searches the real-valued tree with a K-best search, and turns the candidate list into max-log LLRs. Everything runs on one clock of 368.64 MHz, and the RE path accepts one RE every 4 cycles whatever the job parameters.

Lattice reduction with its bounds (``LR_EN``) and the iterative pass (``ITER_EN``) are build options, both on by default. ``tgl_top`` has five parameters:

==============  =======  ==============================================================
Parameter       Default  Meaning
==============  =======  ==============================================================
LR_EN           1        lattice reduction and bounds
ITER_EN         1        iterative pass
NUM_PRB_P       273      PRBs per bank, the descriptor's PRB limit and BUILD[31:16]
JOB_DEPTH_P     512      depth of the job table
RE_CREDITS_P    64       detected REs that the result buffer of egress holds
==============  =======  ==============================================================

The last three keep their defaults in every shipped build. Smaller sizes are set only on units, by the proofs and by the layout of the context store. Three builds ship:

=========================  ==========================  ==============================================================
Build                      Parameters                  Leaves out
=========================  ==========================  ==============================================================
full                       ``LR_EN=1 ITER_EN=1``       nothing
nolr                       ``LR_EN=0 ITER_EN=1``       ``tgl_lll``, ``tgl_bounds``, the transform memory of the
                                                       context store and the back-transform of ``tgl_llr``
noiter                     ``LR_EN=1 ITER_EN=0``       ``tgl_iter``, the a priori side of ``tgl_ingress``, the store
                                                       path of ``tgl_llr`` and the rescored path of ``tgl_egress``
=========================  ==========================  ==============================================================

Without reduction, the QR outputs go to the context store as they are, with ``T = I`` and the bounds of the constellation, and the LLR unit takes ``x = z``. Without the iterative pass, ``s_apr_tready`` stays low and store and rescore jobs are rejected at the push.

Units
-----

.. code-block:: text

   s_ch --> tgl_ingress (channel) --> tgl_qrd --> tgl_lll* --> tgl_bounds* --> tgl_ctx (write)
                                                     |  Q rows, displacement, 1/R_ii
                                                     |  normalized columns, R_ll^2, bounds
                                                     |  permutation, sigma^2, 1/sigma^2, T
   s_re --> tgl_ingress (RE) --> tgl_rot --> tgl_kbest --> tgl_llr --> tgl_egress --> m_llr
                                                              | store        ^ rescored
   s_apr --> tgl_ingress (a priori) ----------------------> tgl_iter* -------+
   AXI4-Lite <--> tgl_regs (registers, job table, soft reset sequence, readback)
                                                              * build options

===========  ==================================================================================
Unit         Function
===========  ==================================================================================
tgl_regs     AXI4-Lite registers, descriptor validation, the 512-entry job table in one RAM with a
             read-ahead window per client, status, counters, interrupt, soft reset sequence
tgl_ingress  RE side: two-beat assembly, binding of REs to jobs and PRB runs by count, framing
             recovery, load triggers and admission. Channel side: context claim, framing recovery,
             column norms, stable sort, sigma and 1/sigma^2
tgl_qrd      sorted, MMSE-extended complex QR on a folded CORDIC systolic array, displacement and
             diagonal reciprocals, handed on in real form
tgl_lll      complex-to-real LLL with size reduction and the Lovasz test, two engines and a shared
             final size reduction, T, T^-1 and the reduction status
tgl_bounds   the lattice bounds of every level from the rows of T^-1 and the constellation
tgl_ctx      context states and owners, field memories by consumer, write-side normalization,
             just-in-time consumer loads, readback
tgl_rot      Q y over 16 real rows, constellation scaling, half displacement and the initial SIC
             centers
tgl_kbest    two lanes of 16 level stages with Schnorr-Euchner enumeration and a K-way merge,
             and the rejoin of the lanes
tgl_llr      back-transform x = T z, bias-corrected metrics, Gray labels, per-bit minima, scaling and
             clamping, context release, candidate lists of store jobs
tgl_iter     candidate window of 2,048 REs, store writes and rescoring with a priori LLRs
tgl_egress   result buffer, rescored results, layer order restore, packing onto m_llr, soft reset
             drain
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
rotation           16 real rows of Q, reciprocals,              18 words of 512 bits, in two
                   displacement                                 banks by word parity
tree (4 groups)    per level: normalized column, R_ll^2,        one word per group
                   zmin, zmax
LLR                permutation, sigma^2, 1/sigma^2, error,      one word
                   reduction status
transform          T and T^-1 (reduction builds only)           8 words of 512 bits
=================  ===========================================  =========================

The rotation memory keeps the 18 words of a context in two banks by word parity, each with its own address register. A consumer load reads the banks in turn, so a context write waits at most one cycle, and no address select fans out to the whole memory. The transform memory is banked the same way. The LLR load reads its four words of ``T`` after the LLR word, and the four words of ``T^-1`` are read only by readback.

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
LLR unit, with the back-transform                      12         15
egress, to the last beat of a two-beat RE taken        6          4
total                                                  209        213
=====================================================  =========  =======

The requirement is 224 cycles. The worst RE latency measured end to end at 8 layers, 16 ports, 64-QAM and K = 8 is 218 cycles (``make test``, test ``top_full_latency_resident``, at 9e1ff3d). The difference to the table comes from the cycles in which an RE waits for its admission slot. The back-transform takes three stages (the 8 x 8 products, then two adder levels), and every build keeps the same 15-cycle LLR unit, so the timing contract does not depend on the build.

A tree stage takes its parents one per cycle over an 8-cycle window in ascending metric order. Each parent arrives with the first children's next-level centers already computed, so after the last parent only the square, scale and add of its children and the merge remain. The merge compares all list heads pairwise and retires one survivor per cycle. The per-stage latency of 11 cycles is asserted in the tree checker.

The reference on the fixed-point design of iterative LR-aided K-best detection (section 2.2) expands a child only once all of its better siblings have been taken by the merge, which bounds the children per level by 2K - 1. We score every child a parent can contribute (at most K, in Schnorr-Euchner order) as soon as the parent arrives, and the merge then takes the heads. An on-demand child is known only after the merge has retired its sibling, and scoring it takes the center update, the square and the add of about four stages, so a merge that retires one survivor per cycle would wait on it at every step. Scoring ahead keeps the merge at one survivor per cycle and the stage at 11 cycles, and the survivors are the same, because the enumeration order per parent is exact. The cost is registers: the tree search holds 480,522 of the full build's 718,678 registers (``make synth`` at b8a9cc3, counted by instance path in the netlist).

Context preparation timing
--------------------------

==================================================  ==========  ==========
Step                                                Budget      Design
==================================================  ==========  ==========
channel ingress, last row beat to the first row     16          12
offered
wait for the QR array's row grid (a row every 15)               0 to 14
QR array, first row in to last context beat out     417         412
reduction at the cap of 16, last QR beat to last    600         547 bound,
reduced beat                                                    529 seen
bounds beat, bounds register, context write to      64          4, and 32
READY, and write holds for consumer loads                       held
total                                               1,024       1,021 bound
==================================================  ==========  ==========

The Design column gives derived figures, except the QR array's 412 cycles (``make test``, test ``unit_qrd``) and the 529 cycles seen in the reduction (``make test``, test ``unit_lll``), both measured at 9e1ff3d. The QR array takes a new matrix row every 15 cycles and a new matrix every 240 cycles. Its real-form output is 34 beats, so the last beat leaves 17 cycles later than the 17 complex beats did, and the QR budget grew by those 17 cycles. The reduction engines take a context every 270 cycles on average back to back (``make test``, test ``unit_lll``, at 9e1ff3d). The requirement is one matrix every 336 cycles and at most 1,024 cycles from the last channel beat to READY at the default swap cap of 16, for any channel. The reduction's bound of 547 cycles is derived below from the events of its loop. The context store can hold prepared beats for consumer loads for at most 32 cycles per context (see Context store write stalls), and the sum of the chain comes to 1,021 cycles. ``top_full_prep_paced`` measures 954 cycles on cap-heavy channels at one matrix per 336 cycles (``make test`` at 9e1ff3d).

Context store write stalls
~~~~~~~~~~~~~~~~~~~~~~~~~~

The write side of the context store takes a prepared beat into one stage and writes it from there. A beat waits in the stage while a consumer load reads its memory in that cycle, and ``prep`` ready stays low while it waits. Readback never holds a beat, because it waits for the loads and the writes alike. The loads come from one trigger per run of 12 REs, at least 48 cycles apart, and each trigger reads:

- the rotation memory on 18 consecutive cycles, alternating between the even and the odd bank,
- each tree group at its four levels, at least 6 cycles apart,
- the LLR memory on one cycle, followed in reduction builds by the transform memory on 4 cycles that alternate between its banks.

A beat that meets its bank therefore waits one cycle, and by then the load has moved on. Loads of different triggers are too far apart to meet the same beat twice. The last beat is the exception. It can meet the rotation bank, then the LLR read, and then the rotation bank again when the rotation load of a later trigger overlaps that LLR read.

===================================  =========================  ==========
Beat                                 Waits for                  Worst hold
===================================  =========================  ==========
TINV 0-3 and T 0-3 (reduction)       transform bank             1 each
DIAG 0-1 and QROW 0-14               rotation bank              1 each
RCOL 3, 7, 11 and 15                 tree group                 1 each
QROW 15, the last beat               rotation bank, LLR read    3
BOUNDS and the other RCOL beats      nothing                    0
===================================  =========================  ==========

The worst total over one context is 32 cycles in the reduction builds and 24 without reduction. It holds whatever the pacing of the beats, and it is reached only by a source that offers each beat just as its bank comes up. The holds delay READY by at most their total, so the chain stays within the requirement at 989 + 32 = 1,021 cycles. They also lengthen the busy time of a reduction engine to at most 34 + 547 + 32 = 613 of its 672 cycles.

Our sources send the beats of a context back to back. A load window can then put the stream in step with its bank only once, so such a context is held at most 9 cycles (1 on the transform beats, 1 on DIAG, 4 on the tree rows and 3 on the rows of Q, the last beat included), or 8 without reduction.

``tgl_ctx_check`` rebuilds the write stage from the ``prep`` handshake. It asserts the limit of the table for every beat and the total of 32 or 24 cycles for every context, so every top-level test checks the bound.

QR array
--------

The array follows the triangular systolic structure: 8 boundary cells and 28 internal cells for R, extended by 16 columns that turn the appended identity into Q1^H and one column that carries the displacement. Instead of feeding the eight extension rows sigma I, the array state starts at R = sigma I and at sigma (1 + j) in the displacement column for each used layer. Each boundary cell runs two vectoring CORDICs (the phase of the incoming element, then the Givens angle), and each internal cell three rotations driven by the boundary's direction bits. The 164 internal cells are folded onto 12 cell units of three CORDIC engines each, and the 8 boundary cells onto a boundary unit of two, 38 engines in all, by a static schedule (``rtl/tgl_qrd_sched_pkg.sv``, generated by ``dv/unit/qrd/gen_sched.py``). A row every 16 cycles would need about 32 engines, but under the pipelining rule of one multiply or two adds per stage it gives about 409 cycles of latency, so we took 15 cycles and the engines that period needs.

Lattice reduction
-----------------

``tgl_lll`` sits between the QR array and the bounds unit in the reduction builds. It takes the real-form QR beats of a context, reduces the leading ``2L`` dimensions and sends the four beats of ``T^-1`` and the four of ``T`` ahead of the reduced reciprocals, displacement, columns and rows. Two engines take contexts in turn, and contexts leave in the order they came. Each engine holds R, T, T^-1, the displacement and the 16 reciprocals in flops and loads the beats straight into them, so the loop starts when RCOL 15 arrives, about 16 cycles before the last beat of the context.

The loop issues a new ``k`` every other cycle on the guess that the iteration ahead keeps its pair. An iteration takes five stages to its size reduction, overflow checks and Lovasz result, and a swap or a stop cancels the iterations behind it. A swap runs through the inverse square root, the Givens coefficients and the rotation of the two rows of R and of the displacement, and the rotated rows are registered with their saturation flag before they are written, because a swap that would saturate is not made. The reciprocals of the two new diagonals come from two Newton-Raphson units. An iteration that needs one of them is issued a cycle before the units deliver it and takes it straight from their output. The rotation of Q does not feed the loop, so it is replayed from a four-entry swap log at 8 columns a cycle, and the loop waits only when the log is full.

The inverse square root runs two of its 20 shift-and-add steps per stage. The second step of a stage is computed for both outcomes of the first in parallel, and each decision is the carry out of bit 31 of its adder, so no separate comparison sits on the path.

One final size reduction serves both engines. It runs one group every 4 cycles with every column of the group in parallel, and each engine has its own issue cycles, so the engines never delay each other. A group reads the row that the group above it wrote, so the groups are serial. The group behind a group carries its row both with and without the updates of the group ahead, and the overflow of the group ahead selects one after rounding, so an overflowing group costs its engine no slot. The second copy costs 16 pairs of small multipliers, 16 rounding adders and about 900 registers.

Reduction latency
~~~~~~~~~~~~~~~~~

The latency of the reduction, from the last QR beat in to the last reduced beat out, follows from the events of the context's loop. With the QR beats arriving back to back and the output never held, a context of ``n`` real dimensions leaves after

``2P + 20 Wk + 24 W1 + 2X + 16E + 4(n - 1) + 38 + a``

cycles, where the events cost:

=====  ==============================================================  ========
Event  Cause                                                           Cycles
=====  ==============================================================  ========
P      loop pass, one issued every other cycle                         2
Wk     swap at k >= 2, through the inverse square root, the Givens     20
       pair, the rotated rows and the write, and the refill of the
       loop for the pass at k - 1
W1     swap at k = 1, whose next pass also needs the new reciprocal    24
       of row 0
X      reciprocal wait, when the pass after a swap at k >= 2 keeps     2
       its pair and the pass at k needs the new reciprocal of row
       k - 1
E      the loop ends on a swap that would saturate and waits for the   16
       rotated rows
n - 1  final size reduction group, with or without overflow            4
a      wait for the engine's group slot                                0 to 3
=====  ==============================================================  ========

The other 38 cycles are fixed. The loop starts at RCOL 15, 16 beats before the last one, and after the last pass come the hand-over to the final size reduction, the pipeline of the last group, the drain, the 42 unload beats and the output register.

A loop at cap ``C`` makes ``W = Wk + W1 <= C`` swaps. Every pass either advances ``k``, swaps or ends the loop, and only a swap at ``k >= 2`` takes ``k`` back, so ``P <= n - 1 + Wk + W``. Also ``X <= Wk``, and ``E = 1`` only when ``W < C``. The latency is therefore at most ``6(n - 1) + 26C + 41`` cycles, which is 547 at ``n = 16`` and ``C = 16``.

At one matrix per 336 cycles each engine takes every other context, 672 cycles apart, and is busy for at most 34 + 547 cycles, so no context waits for an engine. A context that finishes before the one ahead of it leaves 42 cycles after that one, within its own bound.

``unit_lll`` checks the formula. For every context of its interval and back-to-back phases it computes the latency from the model's events, the engine and the slot phase, and requires the measured latency to be exactly that, or exactly 42 cycles after the context ahead when that is later. It checks every context with a cap of at most 16 against the bound of its cap, and the bound at ``n = 16`` and ``C = 16`` against the 582 cycles that the other steps leave. It fails if a swap at ``k = 1``, a swap above, a reciprocal wait, a saturating end, an overflowing group or a slot wait of 3 was never timed. The unit checker asserts what the formula relies on: the reciprocals arrive 6 cycles after their swap, the final groups of an engine resolve exactly 4 cycles apart, and no iteration sits in loop stage 2 or 4 when one resolves. The longest context of ``unit_lll`` takes 529 cycles against the bound of 547 (``make test`` at 9e1ff3d). We found no channel with more than 9 reciprocal waits among 16 swaps.

Bounds
------

``tgl_bounds`` passes every beat of a context and inserts the bounds beat after the last ``T`` beat. It takes the rows of ``T^-1`` from its own output register as they pass and forms the positive and negative row sums in three stages. The row sum limit of the reduction keeps every bound within the 8-bit lattice integers, which the context store checker asserts.

Iterative pass
--------------

``tgl_iter`` holds the candidate window of 2,048 entries in one single-port RAM of 780-bit words (20 macros). An entry carries the K candidates' labels and metric differences, the RE's LLR scale, permutation, layer count, modulation and K, and the erasure and error marks, and a valid bit per entry sits in flops. The LLR unit drives one store beat per RE of a store job in the cycle it drives the RE's result, and a store write always wins the RAM port, so reads keep at least three of every four cycles.

The RE side of ingress walks the job table in order. At a rescore job it hands the descriptor to ``tgl_iter`` and moves on at once, because a rescore job has no REs on s_re. The window reader starts a rescore job once the store REs admitted before the hand-over have all been written, and the RE side holds a store job, taking none of its beats, while an earlier rescore job that overlaps its window range is still reading. ``tgl_ingress_apr`` frames s_apr by the rescore job's layer count and modulation and recovers at every TLAST.

Rescoring takes one RE every two cycles, the rate at which s_apr and m_llr carry REs of 8 layers and 64-QAM (two beats each). Each candidate gets one score, ``2^21 Y - P``, and the eight candidates are sorted once, so the best candidate of each bit value is read from the sorted order. The bit's own a priori term is taken off after rounding, which is exact because ``rnd(x - 2^22 A, 22) = rnd(x, 22) - A``.

The products and the a priori sums are folded over the candidates. An RE stays in the input stage for two cycles, and candidates 0 to 3 enter the arithmetic in the first cycle and candidates 4 to 7 in the second. The arithmetic is therefore built for four candidates, with 16 multipliers for ``D_c * SC`` (four partial products per candidate) and four masked a priori sums, and the plain sum of the RE's a priori values is formed in both cycles. The keys of the first four candidates wait in the key stage for the other four, and from the sort on the pipeline handles all eight candidates of an RE at once.

The pipeline's ready is low in the cycle after each RE it takes, and the issue in ``tgl_iter`` waits for it. The input registers load whenever ready is high, so the input valid drives no enable, and the upper half's metric differences move into the multiplier's input registers for the second cycle, which keeps a multiplexer off the multipliers. The RE's labels and a priori values move on second halves only, so each of their registers serves two stages. They also wait beside the sort in registers that move on every second level, rather than in the sort's tag registers, and after the sort the a priori values skip one register. An RE's result leaves 18 cycles after its issue, and results are at least two cycles apart.

Egress takes detection results from its result buffer and rescored results from a queue in ``tgl_iter``, and serves whichever holds the next job's slot. Rescored REs return no credit, since they never took one.

Soft reset
----------

A soft reset runs through drain, reset and flush phases (interface specification, Resets). The datapath units take the reset from ``tgl_ctl_if``. The QR array has no datapath reset port, so its reset input is the AND of ``rst_n`` and the datapath reset.
