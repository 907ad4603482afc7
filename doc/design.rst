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
nolr                       ``LR_EN=0 ITER_EN=1``       ``tgl_lll``, ``tgl_bounds``, the transform memory and
                                                       reduction status of the context store, and the
                                                       back-transform of ``tgl_llr``
noiter                     ``LR_EN=1 ITER_EN=0``       ``tgl_iter``, the a priori side of ``tgl_ingress`` with the
                                                       rescore hand-over of RE ingress, the store path of
                                                       ``tgl_llr`` and the rescored path of ``tgl_egress``
=========================  ==========================  ==============================================================

Every build compiles the same file list (``rtl/tgl_rtl.f``), and the two parameters drop these parts by generate blocks. Without reduction, the QR outputs go to the context store as they are, with ``T = I`` and the bounds of the constellation, and the LLR unit takes ``x = z``. Without the iterative pass, ``s_apr_tready`` stays low and store and rescore jobs are rejected at the push.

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
transform          T (reduction builds only)                    8 words of 512 bits, in two
                                                                banks by word parity
inverse            T^-1 (reduction builds only)                 8 words of 512 bits
=================  ===========================================  =========================

The rotation memory keeps the 18 words of a context in two banks by word parity, each with its own address register. A consumer load reads the banks in turn, so a context write waits at most one cycle, and no address select fans out to the whole memory. The transform memory is banked the same way, and the LLR load reads its eight words of ``T`` after the LLR word, alternating between the banks. The inverse memory is read only by readback, so a ``T^-1`` beat never waits for a load.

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

The rotation and the LLR unit exceed their budgets by 4 and 3 cycles, which the 11 cycles between the design total and the requirement absorb. The requirement is 224 cycles. The table is that of an RE of two m_llr beats. An RE of one beat (``L * Qm <= 32``) leaves with its first beat, so its last beat is taken one cycle earlier. An RE's last s_re beat may also wait in RE ingress for the RE's admission slot. That wait is 0 for an RE that finds ingress idle, and grows when REs arrive back to back, because ingress then takes each RE ahead of its slot. The RE path itself has the same latency for every layer count, K and modulation. Measured end to end over the 42 job shapes of ``latency_configs`` (1 to 8 layers with every modulation, K 1 to 8, and 1, 2, 7 and 16 ports), the latency depended on the job only through the beat count:

========================  ===================  ===============  ========================================
REs on s_re               One-beat REs         Two-beat REs     Make target (commit 94415cb)
========================  ===================  ===============  ========================================
back to back              217 (212 to 217 in   218              ``run-top_BUILD_latency_configs`` on
                          the first job)                        every build
with gaps                 212 to 217           213 to 218       ``run-top_full_latency_configs_gaps``
========================  ===================  ===============  ========================================

The back-transform takes three stages (the 16 x 8 products, then two adder levels), and every build keeps the same 15-cycle LLR unit, so the timing contract does not depend on the build.

A tree stage takes its parents one per cycle over an 8-cycle window in ascending metric order. Each parent arrives with the first children's next-level centers already computed, so after the last parent only the square, scale and add of its children and the merge remain. The merge compares all list heads pairwise and retires one survivor per cycle. The per-stage latency of 11 cycles is asserted in the tree checker.

The reference on the fixed-point design of iterative LR-aided K-best detection (section 2.2) expands a child only once all of its better siblings have been taken by the merge, which bounds the children per level by 2K - 1. We score every child a parent can contribute (at most K, in Schnorr-Euchner order) as soon as the parent arrives, and the merge then takes the heads. An on-demand child is known only after the merge has retired its sibling, and scoring it takes the center update, the square and the add of about four stages, so a merge that retires one survivor per cycle would wait on it at every step. Scoring ahead keeps the merge at one survivor per cycle and the stage at 11 cycles, and the survivors are the same, because the enumeration order per parent is exact. The cost is registers, since the tree search holds 480,522 of the full build's 718,678 registers (``make synth`` at b8a9cc3, counted by instance path in the netlist).

Context preparation timing
--------------------------

==================================================  ==========  ==========
Step                                                Budget      Design
==================================================  ==========  ==========
channel ingress, last row beat to the first row     16          12
offered
wait for the QR array's row grid (a row every 15)               0 to 14
QR array, first row in to last context beat out     417         416
reduction at the cap of 16, last QR beat to last    600         543 bound
reduced beat
bounds beat, bounds register, context write to      64          4, and 32
READY, and write holds for consumer loads                       held
total                                               1,024       1,021 bound
==================================================  ==========  ==========

The Design column gives derived figures, except the QR array's 416 cycles, which ``unit_qrd`` requires exactly (see QR array). The measured latency and interval of the reduction are given under Reduction latency. The QR array takes a new matrix row every 15 cycles and a new matrix every 240 cycles, and its output is 34 beats in real form. The requirement is one matrix every 336 cycles and at most 1,024 cycles from the last channel beat to READY at the default swap cap of 16, for any channel. The reduction's bound of 543 cycles is derived below from the events of its loop, and 546 cycles of the chain are its share. The context store can hold prepared beats for consumer loads for at most 32 cycles per context (see Context store write stalls).

The chain has 11 cycles to spare, which a clean-up and the faster swaps of the reduction left. The registers that the layout of the QR array needs put each boundary row 19 cycles after the one before, so stage 7 starts 133 cycles after its row (see QR array). To keep within the requirement, the array takes a row straight into its row registers and rounds the last diagonal on its way into the reciprocal unit rather than in a register of its own, and the reduction engine starts its unload in the cycle after the final size reduction ends whenever the rotation of its Q rows is already done, which the formula of the reduction latency assumes. The first context beat carries every reciprocal, and the context store and the reduction take the beats in their order, so the drain cannot start before the last reciprocal.

The preparation times measured by ``top_full_prep_paced`` and ``top_full_prep_loaded`` are given in the README's table of measured results.

Context store write stalls
~~~~~~~~~~~~~~~~~~~~~~~~~~

The write side of the context store takes a prepared beat into one stage and writes it from there. A beat waits in the stage while a consumer load reads its memory in that cycle, and ``prep`` ready stays low while it waits. Readback never holds a beat, because it waits for the loads and the writes alike. The loads come from one trigger per run of 12 REs, at least 48 cycles apart, and each trigger reads:

- the rotation memory on 18 consecutive cycles, alternating between the even and the odd bank,
- each tree group at its four levels, at least 6 cycles apart,
- the LLR memory on one cycle, followed in reduction builds by the transform memory on 8 cycles that alternate between its banks.

A beat that meets its bank therefore waits one cycle, and by then the load has moved on. Loads of different triggers are too far apart to meet the same beat twice. The last beat is the exception. It can meet the rotation bank, then the LLR read, and then the rotation bank again when the rotation load of a later trigger overlaps that LLR read.

===================================  =========================  ==========
Beat                                 Waits for                  Worst hold
===================================  =========================  ==========
T 0-7 (reduction)                    transform bank             1 each
DIAG 0-1 and QROW 0-14               rotation bank              1 each
RCOL 3, 7, 11 and 15                 tree group                 1 each
QROW 15, the last beat               rotation bank, LLR read    3
TINV 0-7, BOUNDS, other RCOLs        nothing                    0
===================================  =========================  ==========

The worst total over one context is 32 cycles in the reduction builds and 24 without reduction. It holds whatever the pacing of the beats, and it is reached only by a source that offers each beat just as its bank comes up. The holds delay READY by at most their total, so the chain comes to 989 + 32 = 1,021 cycles. They also lengthen the busy time of a reduction engine to at most 34 + 543 + 32 = 609 of its 672 cycles.

Our sources send the beats of a context back to back. A load window can then put the stream in step with its bank only once, so such a context is held at most 9 cycles (1 on the transform beats, 1 on DIAG, 4 on the tree rows and 3 on the rows of Q, the last beat included), or 8 without reduction.

``tgl_ctx_check`` rebuilds the write stage from the ``prep`` handshake. It asserts the limit of the table for every beat and the total of 32 or 24 cycles for every context, so every top-level test checks the bound.

QR array
--------

The array follows the triangular systolic structure: 8 boundary cells and 28 internal cells for R, extended by 16 columns that turn the appended identity into Q1^H and one column that carries the displacement. Instead of feeding the eight extension rows sigma I, the array state starts at R = sigma I and at sigma (1 + j) in the displacement column for each used layer. Each boundary cell runs two vectoring CORDICs (the phase of the incoming element, then the Givens angle), and each internal cell three rotations driven by the boundary's direction bits. The 164 internal cells are folded onto 12 cell units of three CORDIC engines each, and the 8 boundary cells onto a boundary unit of two, 38 engines in all, by a static schedule (``rtl/tgl_qrd_sched_pkg.sv``, generated by ``dv/unit/qrd/gen_sched.py``). A row every 16 cycles would need about 32 engines, but under the pipelining rule of one multiply or two adds per stage it gives about 409 cycles of latency, so we took 15 cycles and the engines that period needs.

Rows enter every 15 cycles at phase 0. A row is taken in the cycle before phase 0, straight into the row registers, with the columns at or above the layer count set to zero. The displacement input is summed from the row registers over the next two cycles. Boundary row ``s`` starts ``19 s`` cycles after its row enters, and every internal cell starts 1 to 15 cycles after the boundary of its row. A cell one cycle behind its boundary takes the directions that the boundary computed in the last cycle, and every other cell reads them from the boundary's direction registers of its row one stage ahead of their use.

The units, the boundary and the array logic are laid out apart, so every word that crosses the array ends in a register of the unit that uses it, with at most a select in front of that register. Such a path does not depend on where the floorplan puts its ends.

===============================  ============================  =============================================
Word                             Driven by                     Registered at the receiver
===============================  ============================  =============================================
``rst_n``                        port                          one reset register in each internal unit and
                                                               in the boundary, two in the array logic (row
                                                               side and output side)
``unit_x``, the x of each unit   gain compensation register    after the unit select, and again after the
                                                               row select, in each internal unit. After the
                                                               unit select in the boundary
``row_x``, the row registers     array logic                   after the row select in each internal unit
``live_negate``, ``live_first``  boundary engines, this cycle  lag registers in each internal unit
``live_second``
``negate``, ``dir_first``,       boundary direction registers  ``pre_negate`` and ``pre_dir`` after the stage
``dir_second``                                                 select in each internal unit
``phase``, ``token_pipe``,       array logic                   registers after the table lookup or the stage
``params``                                                     select in each unit and in the boundary
===============================  ============================  =============================================

``tgl_qrd`` wires each internal unit and the boundary only to the words that their schedule can select, and ties their other input pins to zero. The masks are computed at elaboration by constant functions in ``tgl_qrd_pkg`` from the schedule tables (``SLOT``, ``UNIT_SOURCE``, ``UNIT_TAP``, ``STAGE_START``, ``BOUNDARY_STAGE`` and ``BOUNDARY_SOURCE``), so a regenerated schedule keeps them right. A word is kept if a lookup at any phase from 0 to 14 can select it, whether or not that slot holds a cell, and the stage tags of a unit also count stage 0 because they are zero out of reset.

=================================  ============================================  =============================
Input                              Kept at an internal unit                      Kept at the boundary
=================================  ============================================  =============================
``row_x``                          columns of its stage-0 slots (2 to 4 of 25)   column 0
``unit_x``                         sources of its slots (2 to 5 of 12)           units 0 to 6
``token_pipe``                     its taps (12 to 15 of 149 positions)          the 8 stage starts
``params``                         stages of its displacement cells (unit 7)     sigma of every stage
``negate``, ``dir_first``,         stages of its slots, and only the bits that   not an input
``dir_second``                     its pipeline positions take (never bit 0 of
                                   ``dir_second``)
``live_negate``, ``live_first``,   units with a cell one cycle behind its        not an input
``live_second``                    boundary (units 0 to 6)
=================================  ============================================  =============================

An internal unit keeps 641 to 824 of its 3,137 data inputs, against 890 to 2,585 with a timing arc in its abstract, where synthesis could only drop a select bit that is constant in every slot. The masks are applied in ``tgl_qrd`` and leave the unit and boundary modules as they are, so their layouts stay valid.

The register after the unit select of the boundary makes each step from one boundary row to the next 19 cycles instead of 18. The two registers of an internal unit keep the cells of a column 19 cycles apart. With one register a column would be 18 cycles apart, a multiple of 3, so it would meet only a third of the 15 phases, and ``gen_sched.py`` finds no schedule for 12 units that way (13 would be needed). The row words take one register, so a stage-0 cell can still start one cycle after its boundary. The lag registers sit in the internal units and not in the boundary, so the directions of a cell one cycle behind its boundary take no extra cycle. The path into them runs from a boundary register through at most one adder of the boundary engine to a register of the unit.

Two paths keep logic behind a crossing. Column 0 of the row registers feeds the head stage of the boundary directly for stage 0, which is its only load, so it can be placed beside the boundary. The last diagonal is rounded between the boundary's ``out_value`` and the reciprocal unit, whose first stage only normalizes.

From the first row taken to the last context beat, the array takes 416 cycles when the last row updates the state (16 ports) and 407 when the last row is held, at one matrix every 240 cycles. ``unit_qrd`` and the unit checker require both figures exactly, and the 240-cycle interval (``make run-unit_qrd`` at 75c63b5).

The reset registers of every part capture ``rst_n`` in the same cycle, so all parts leave reset together and their phases stay aligned after a reset of any length. If ``rst_n`` is high from cycle ``n`` on, the reset registers are high from cycle ``n + 1``, the phase is 0 in cycle ``n + 1``, and ``mat.ready`` is first high in cycle ``n + 15``, the first take phase. ``mat.ready`` is low in every cycle in which a reset register is low, and ``tgl_qrd_check`` asserts this for every reset register of the array. Neither the ready nor the take looks at ``rst_n`` itself, so no path runs from the reset port to the ready port or to the enables of the row registers. In the first cycle of a reset the reset registers are still high, so a row can be taken then. It is cleared by the reset registers in the next cycle, and channel ingress, which sent it, is reset at the same edge. The beat register of ``prep`` is cleared at the end of the second reset cycle, so ``prep.valid`` is masked by the output-side reset register until then.

Lattice reduction
-----------------

``tgl_lll`` sits between the QR array and the bounds unit in the reduction builds. It takes the real-form QR beats of a context, reduces the leading ``2L`` dimensions and sends the eight beats of ``T^-1`` and the eight of ``T``, two rows of 16-bit entries in each, ahead of the reduced reciprocals, displacement, columns and rows. Two engines take contexts in turn, and contexts leave in the order they came. Each engine holds R, T, T^-1, the displacement and the 16 reciprocals in flops and loads the beats straight into them, so the loop starts when RCOL 15 arrives, about 16 cycles before the last beat of the context.

Each engine sends its beats from an output register of its own. A counter holds the kind and index of the next beat and selects the arrays and the row of the Q store straight from its flops, so the multiplexer of R, T, T^-1, the reciprocals, the displacement and Q lies between two registers. The output register can take the first beat of a context while the other engine is still unloading, and it holds that beat until the dispatch turns to its engine. The dispatch has no output register. It passes the beats of the engine in turn through a 2:1 select and gives the ready of the bounds unit to that engine only. The output of ``tgl_lll`` is therefore a path across units, from an engine's output register through one select level in the dispatch into ``tgl_bounds``. The unit checker asserts that an engine holds a stalled beat, that only the engine in turn is released and that each engine sends its beats in order.

Each engine is split into two modules. ``tgl_lll_core`` holds the state arrays with their load from the prep beats, their write-back from the loop and from the final size reduction, the swap loop itself, and the unload multiplexer with the ``out_data`` register. ``tgl_lll_engine`` keeps the control state machine, the header register, the other fields of the output register, the beat counter, the Q rotation and the Q store, and passes the store's unload row to the core. The read and write buses between the arrays and the loop (about 16,500 bits) then stay inside one module, and the core's edge is crossed only by the buses that the engine's own ports carry:

===============  =========  =====  ==================================================
Core ports       Direction  Bits   Connected to
===============  =========  =====  ==================================================
``in_data``      input      384    prep beats (R columns, reciprocals, displacement)
``group_*``      input      8,965  write-back of the final size reduction
``r_mat``        output     4,608  final size reduction
``t_mat``        output     4,096  final size reduction
``tinv_mat``     output     4,096  final size reduction
``recip``        output     384    final size reduction
``unload_data``  input      512    Q store row for the unload
``out_data``     output     512    beat of the output register
``log_*``        both       38     swap log to the Q rotation
control          both       49     clock, reset, load strobes, loop start and result,
                                   clean-up hand-over, unload counter
===============  =========  =====  ==================================================

The core holds every entry of R in 18 bits, and the loop works on these words. Its mu product takes an 18-bit entry and its update adders are 27 bits wide. The diagonal stays within 16 bits, so the Lovasz test, the squares and ``rho2`` keep their widths. A reduced ``R[k-1][k]`` also lies within 16 bits whenever a swap can be due, so the loop carries only its low 16 bits past the update. A prep beat loads its 16-bit words sign-extended, and the unload sends the low 16 bits.

The loop issues a new ``k`` every other cycle on the guess that the iteration ahead keeps its pair. An iteration takes five stages to its size reduction, range checks and Lovasz result, and a swap or a stop cancels the iterations behind it. Each pair of rows multiplies by a copy of mu of its own, so that mu drives 6 products instead of 48, and the copies are kept because synthesis would join them. A swap runs through the inverse square root, the Givens pair and the rotation of the two rows of R and of the displacement. The rotated rows are registered with their range flags before they are written, because a swap whose rotated R leaves 18 bits or whose new diagonal leaves 16 bits is not made. A swap that saturates d is made. It sets OVERFLOW and the core's sticky ``mark_error``, which the engine turns into the error bit of the context. The reciprocals of the two new diagonals come from two Newton-Raphson units. An iteration that needs one of them is issued a cycle before the units deliver it and takes it straight from their output. The rotation of Q does not feed the loop, so it is replayed from a four-entry swap log at 8 columns a cycle, and the loop waits only when the log is full.

When ``a^2 + c^2`` is below ``2^10``, the loop takes ``a`` and ``c`` times ``2^5`` into the Givens products. The inverse square root takes such an input as the value times ``2^10``. Its normalized mantissa is the same, so the unit only lowers the final shift by 5, and nothing is added in front of its leading-one detector. A due swap stops the loop with DEGENERATE only when ``a`` and ``c`` are both 0.

A size reduction or a swap that would leave a range hands the arrays to a clean-up while the context has one left. The loop flushes its pipeline, keeps its status and swap count, and waits in its clean-up state. It raises ``clean`` once every reciprocal is current, and the engine runs the final size reduction on the arrays through the usual group write-back, which the loop leaves alone while ``clean`` is high. The engine answers with a one-cycle ``clean_end``, with ``clean_overflow`` set in that cycle when a group was not made. The loop then repeats the pass at the ``k`` of the overflow, or ends with OVERFLOW. A context has ``max(1, ceil(C / 16))`` clean-ups from its loop start, and an overflow with none left ends the loop at once.

==================  =========  ========================================================
Loop hand-over      Direction  Meaning
==================  =========  ========================================================
``done``            output     the loop has ended and every reciprocal is current
``clean``           output     level, a clean-up is due and every reciprocal is current
``clean_end``       input      one-cycle pulse, the clean-up's last group has resolved
``clean_overflow``  input      with ``clean_end``, a group of the clean-up was not made
``mark_error``      output     sticky until the loop start, a swap saturated d
==================  =========  ========================================================

The inverse square root runs its 20 shift-and-add steps in 6 cycles. The first cycle normalizes the input and takes steps 1 and 2, four stages take four steps each, and the last cycle takes steps 19 and 20 ahead of the rounding. Each step takes its decision from the carry out of bit 31 of its own three-input adder, so no comparator sits between the steps of a stage. From step 16 on, ``x >> 2i`` is 0 and those adders have two inputs. With five steps in each of four stages and none in the first and last cycles, a stage set the clock in the synthesis of the whole design. Three steps a stage would add a cycle to every swap, and the bound below would then exceed 546 cycles.

One final size reduction serves both engines. It runs one group every 4 cycles with every column of the group in parallel, and each engine has its own issue cycles, so the engines never delay each other. A group reads the row that the group above it wrote, so the groups are serial. The group behind a group carries its row both with and without the updates of the group ahead, and the overflow of the group ahead selects one after rounding, so an overflowing group costs its engine no slot. The second copy costs 16 pairs of 20 by 13-bit multipliers and 16 rounding adders with their registers.

Groups issue at least two cycles apart, so a group holds the update stage for two cycles. The R updates are made in the first, because the bypass of the next group reads them then. ``T`` and the ``T^-1`` row take the low 8 columns in the first cycle and the high 8 in the second, from a column select and multipliers that registers load a cycle ahead, and the range flags of the high ``T`` columns join the overflow at the commit. The products ``mu R`` and ``mu T`` are formed as 20 by 11 and 16 by 9 products of the wide factor and the narrow one, whichever of ``mu`` and the entry is narrow enough. When neither is, the product is at least ``2^20`` or ``2^16`` and the group overflows in any case, so the unit flags it instead of multiplying. The products of ``T^-1`` stay 16 by 16, because they cancel in the row sum, which is formed exactly in 37 bits and tested against the range of ``T^-1`` at the commit.

The final size reduction holds the entries of R above the diagonal in 20 bits, while the engines' arrays and their write-back hold 18. The unit keeps bits 19 and 18 of the 120 entries above the diagonal of each engine in its own 480 flops. They are loaded with the sign of the engine's word at every start, and every group that is made writes them in the cycle of the engine's write-back. The bypass of the group ahead, the kept row, the mu products (20 by 13 bits), the updates and the range checks all work on the 20-bit values. Rows above the group are checked against 20 bits and row ``j`` against 16 bits. The rows below the group are not checked, because a dropped group can leave them wider. The high bits are written from the registers of the update stage, so nothing is added between the unit's outputs and the engines' write-back multiplexers. The unit is started for the final size reduction and for every clean-up through the same ports, and each start reloads the high bits and clears the unit's flags for that engine.

When the loop raises ``clean``, the engine starts the final size reduction a cycle later and waits in its clean-up state. A cycle after the unit's ``done`` it sends ``clean_end`` from a flop, with ``clean_overflow`` set to the unit's ``overflow`` for the engine, and a cycle later it is back in its loop state. ``clean_end`` therefore comes ``4(n - 1) + 5 + a`` cycles after the first cycle of ``clean``, where ``a`` is the slot wait (0 to 3). The engine latches a group dropped in any clean-up and the DEGENERATE of any clean-up, and clears both at the first beat of the next context. The header's error bit in the output register is set for a framing error of the matrix, a group dropped in a clean-up or in the final size reduction, or ``mark_error``. The status ORs the latched flags into OVERFLOW and DEGENERATE.

The engine registers every beat it takes before its blocks (522 flops), so the core's load inputs and the Q store's write come from flops and no input port drives the wide write enables across the die. ``loop_start`` is still decoded from the ports, so the loop starts in the same cycle as before and reads RCOL 15 a cycle after the register writes it. The Q rotation reads its first rows just after QROW 15 has been written, and the unload reads Q rows only from its 27th beat on, so the register moves no latency (``unit_lll`` times every paced context against the formula below).

The engine's output register has a skid entry behind it. An unload take depends only on the engine's state and a registered ``unload_open``, so ``out_ready`` never reaches the core's ``unload_take``, and the skid entry keeps a beat that ``out_ready`` did not accept while the take replaces it. The first beat of a context also waits for an empty main entry, so that no beat of the context before shows after it. The Q store is read a beat ahead, at the row after the counter's, into a register in front of the core, so the row crosses the die in a cycle of its own. Neither moves the beat timing of an unstalled context (``unit_lll`` at vector seeds 1 and 2).

The unit checker (``tgl_lll_check`` with ``tgl_lll_clean_check`` for each engine, and ``tgl_lll_result_check`` for the contexts that leave) asserts that an engine's words of R change during a run of the final size reduction, clean-up or final, only at the write of one of its groups, that row ``j`` is in 16 bits after its group is made, that every entry is in 16 bits after a run without a dropped group, and that the loop writes nothing while a run is on. It checks that a clean-up follows only an overflowing size reduction or swap with a clean-up left, that a context never has more clean-ups than its cap allows, that ``clean_end`` comes exactly a cycle after the unit's ``done`` with its overflow, that a due swap with ``a^2 + c^2`` below ``2^10`` is made unless ``a`` and ``c`` are 0, that d after every swap is its own rotation, and that OVERFLOW and the error bit are set exactly for their causes. It also asserts the size and Lovasz conditions on every context that leaves, with the tolerances and exemptions of the numerics note.

Reduction latency
~~~~~~~~~~~~~~~~~

The latency of the reduction, from the last QR beat in to the last reduced beat out, follows from the events of the context's loop. With the QR beats arriving back to back and the output never held, a context of ``n`` real dimensions leaves after

``max(2P + 14 Wk + 18 W1 + 2X + 10E + S - 4F + 4(n - 1) + 37 + a, 44)``

cycles, where ``S`` is the sum of ``4(n - 1) + 10 + a_c`` over the clean-ups of the context and the events cost:

======  ==============================================================  ==================
Event   Cause                                                           Cycles
======  ==============================================================  ==================
P       loop pass, one issued every other cycle                         2
Wk      swap at k >= 2, through the inverse square root, the Givens     14
        pair, the rotated rows and the write, and the refill of the
        loop for the pass at k - 1
W1      swap at k = 1, whose next pass also needs the new reciprocal    18
        of row 0
X       reciprocal wait, when the pass after a swap at k >= 2 keeps     2
        its pair and the pass at k needs the new reciprocal of row
        k - 1
E       swap that overflows, which waits for its rotated rows before    10
        the loop ends or hands over to a clean-up
S       clean-up, with its hand-over, its n - 1 groups in the           4(n - 1) + 10 + a_c
        engine's slots, the return and the refill of the loop
F       the clean-up ends the loop, which saves the refill              -4
n - 1   final size reduction group, with or without overflow            4
a       wait for the engine's group slot in the final size reduction    0 to 3
a_c     the same wait in a clean-up                                     0 to 3
======  ==============================================================  ==================

``P`` counts every pass that resolves, the pass that overflows and the pass that a clean-up repeats included. ``E`` counts every swap that overflows, whether it ends the loop or starts a clean-up, and ``F`` is 1 when a clean-up with a group not made ends the loop. A slot wait counts the cycles from the first cycle in which the final size reduction can issue a group of the engine, two cycles after the engine sees ``done`` or ``clean``, to the cycle of its first group.

A clean-up takes ``4(n - 1) + 10 + a_c`` cycles beyond its pass. The loop enters its clean-up state in the cycle after the overflow resolves, and the engine starts the final size reduction a cycle later, so the first group can issue 3 cycles after the overflow. Its ``n - 1`` groups resolve 4 cycles apart, the first 5 cycles after its issue. The engine registers ``clean_end`` a cycle after the unit reports done, the loop issues the repeated pass in the next cycle, and that pass resolves 5 cycles later. A clean-up that ends the loop leaves its state in the cycle after ``clean_end`` and saves the 4 cycles of the refill.

The other 45 cycles are fixed. The loop starts at RCOL 15, 16 beats before the last one, and after the last pass come the hand-over to the final size reduction, the pipeline of the last group, the 50 unload beats and the engine's output register. The engine starts its unload in the cycle after the final size reduction ends, unless it has to wait in its drain state. It waits there until the last beat of its context has been taken, and while the rotation of its Q rows is still running.

The wait for the last beat sets a floor of 52 cycles, because the unload then starts two cycles after that beat and takes 50 cycles. Only a one-layer context (``n = 2``) reaches it. Its loop makes a single pass without a swap, so the sum comes to 51 when its group takes the first slot (``a = 0``). Its final size reduction then ends in the cycle of the last beat, and the context leaves at 52 cycles. The formula leaves out the wait for the rotation.

A loop at cap ``C`` makes ``W = Wk + W1 <= C`` swaps and at most ``U = max(1, ceil(C / 16))`` clean-ups. Every pass either advances ``k``, swaps, ends the loop or is repeated after a clean-up, and only a swap at ``k >= 2`` takes ``k`` back, so ``P <= n - 1 + Wk + W + U``. Also ``X <= Wk`` and ``E <= U + 1``, and an ``E`` that ends the loop needs ``W < C``. A swap then costs at most 20 cycles with its pass and its reciprocal wait, and a clean-up at most ``4(n - 1) + 25`` with the swap that overflowed, its repeated pass and a slot wait of 3. The latency is therefore at most

``6(n - 1) + 20C + 48 + U (4(n - 1) + 25)``

cycles, which is 543 at ``n = 16`` and ``C = 16`` with its one clean-up, within the share of 546 cycles that the preparation chain gives the reduction (``LLL_LAT_MAX``). Without a clean-up the same loop takes at most 458 cycles. The least value of the bound is 83 cycles, at ``n = 2`` and ``C = 0``, so the floor never raises it.

At one matrix per 336 cycles each engine takes every other context, 672 cycles apart, and is busy for at most 34 + 543 cycles at the default cap, so no context waits for an engine. A context that finishes before the one ahead of it leaves 50 cycles after that one, within its own bound.

``unit_lll`` checks the formula. For every context of its interval, back-to-back and event phases it computes the latency from the model's events, the engine and the slot phases, and requires the measured latency to be exactly that, or exactly 50 cycles after the context ahead when that is later. The unit checker asserts what the formula relies on: the reciprocals arrive 6 cycles after their swap, the final groups of an engine resolve exactly 4 cycles apart, and no iteration sits in loop stage 2 or 4 when one resolves. We found no channel with more than 9 reciprocal waits among 16 swaps.

Bounds
------

``tgl_bounds`` passes every beat of a context and inserts the bounds beat after the last ``T`` beat. It takes the rows of ``T^-1`` from its own output register as they pass and forms the low and high row sums in three stages, which hold the scaled entries, the sums of four and the clamped bounds. The sums are exact in 23 bits, because 16 entries of at most 32,767 times a constellation end of at most 8 reach 4,194,176 in magnitude. A low sum is never positive and a high sum never negative, so the last stage clamps ``zmin`` from below at -127 and ``zmax`` from above at 127. The unit checker compares the sums before the clamp and the bounds after it with its own model, and the context store checker asserts that every bound lies in ``[-127, 127]`` with ``zmin <= zmax``.

Iterative pass
--------------

``tgl_iter`` holds the candidate window of 2,048 entries in one single-port RAM of 780-bit words (20 macros). An entry carries the K candidates' labels and metric differences, the RE's LLR scale, permutation, layer count, modulation and K, and the erasure and error marks, and a valid bit per entry sits in flops. The LLR unit drives one store beat per RE of a store job in the cycle it drives the RE's result, and a store write always wins the RAM port, so reads keep at least three of every four cycles.

The RE side of ingress walks the job table in order. At a rescore job it hands the descriptor to ``tgl_iter`` and moves on at once, because a rescore job has no REs on s_re. The window reader starts a rescore job once the store REs admitted before the hand-over have all been written, and the RE side holds a store job, taking none of its beats, while an earlier rescore job that overlaps its window range is still reading. ``tgl_ingress_apr`` frames s_apr by the rescore job's layer count and modulation and recovers at every TLAST.

Rescoring takes one RE every two cycles, the rate at which s_apr and m_llr carry REs of 8 layers and 64-QAM (two beats each). Each candidate gets one score, ``2^21 Y - P``, and the eight candidates are sorted once, so the best candidate of each bit value is read from the sorted order. The bit's own a priori term is taken off after rounding, which is exact because ``rnd(x - 2^22 A, 22) = rnd(x, 22) - A``.

The products and the a priori sums are folded over the candidates. An RE stays in the input stage for two cycles, and candidates 0 to 3 enter the arithmetic in the first cycle and candidates 4 to 7 in the second. The arithmetic is therefore built for four candidates, with 16 multipliers for ``D_c * SC`` (four partial products per candidate) and four masked a priori sums, and the plain sum of the RE's a priori values is formed in both cycles. The keys of the first four candidates wait in the key stage for the other four, and from the sort on the pipeline handles all eight candidates of an RE at once.

The pipeline's ready is low in the cycle after each RE it takes, and the issue in ``tgl_iter`` waits for it. The input registers load whenever ready is high, so the input valid drives no enable, and the upper half's metric differences move into the multiplier's input registers for the second cycle, which keeps a multiplexer off the multipliers. The RE's labels and a priori values move on second halves only, so each of their registers serves two stages. They also wait beside the sort in registers that move on every second level, rather than in the sort's tag registers, and after the sort the a priori values skip one register. An RE's result leaves 18 cycles after its issue, and results are at least two cycles apart.

Egress takes detection results from its result buffer and rescored results from a queue in ``tgl_iter``, and serves whichever holds the next job's slot. Rescored REs return no credit, since they never took one.

Reset
-----

``tgl_top`` registers ``rst_n`` once for each unit, in a reset register of the unit's own (``tgl_reset_reg``), and the unit takes that register as its reset. All units therefore leave reset together, one cycle after ``rst_n`` rises. The registers are marked ``keep``, because synthesis would otherwise join the equal copies into one. ``make synth`` fails unless the netlist holds one reset register for each unit of the build.

No unit reads the port, so the readies, the valids and ``irq`` that the block drives are ANDed with ``rst_n`` itself at the ports. This keeps the port behaviour of the interface specification (Resets). The valids and readies that come in reach the units unmasked. Masking them would drop a held valid in the first cycle of ``rst_n`` under a unit that is not yet in reset, which breaks the stream rules at the unit. A unit can therefore take a beat or a write in that cycle that the port did not give, and every unit is reset at the end of the next cycle, so nothing of it remains.

The reset is timed in three parts:

* The port reaches only the reset registers and the handshake gates, so the synthesis of the whole design gives ``rst_n`` the delays of the data inputs. The path to a reset register has no logic, so its wire can take the 70 % of the period that the input delay leaves. The gated handshakes are paths between ports, or from a unit to a port, like the handshakes themselves.
* A reset register drives its own unit alone and is meant to sit at that unit's reset pin. Each unit's layout takes its reset at its pin at 30 % of the period, as for any input.
* Inside a unit the reset is a net to every register, which the router buffers. ``make synth`` times it within the clock from each reset register.

The synthesis of the whole design is flat and has no unit pins, so ``make synth`` checks the 30 % share where the net of each reset register ends instead. It follows the net through buffers and inverters to the first other cells, which lie inside the unit, and fails if the latest arrival there is later than 30 % of the period. A net that meets the share at its ends meets it at the unit's pin, which lies before them. Where a unit first combines the reset with its datapath reset, the net ends at that gate. The net of the QR array is followed further, through the AND of the datapath reset in ``tgl_top`` (or the gate that synthesis makes of it) to the array's own reset registers, and is held to the same share there. The arrivals rest on the wire estimate of synthesis, and the distance from a reset register to its unit is set by a layout of the top level, which no row provides.

The README's run table gives the latest reset arrival of each build against its budget, from ``make synth-full`` and ``make synth-noiter`` at b214ef0 and ``make synth-nolr`` at ee5eac4. The ``reset.rpt`` of these runs also shows, under ideal clocks:

* The net of the register unit, with 373 to 436 ends, arrives latest in every build.
* The net of the QR array reaches the array's reset registers through the AND by 152.2 ps (full), 151.4 ps (noiter) and 151.7 ps (nolr).
* The worst path from a reset register in the full build has 1,092.2 ps of slack. It runs from the register of the reduction through the reduction's ready into the output register of the QR array.

Soft reset
----------

A soft reset runs through drain, reset and flush phases (interface specification, Resets). The datapath units take the reset from ``tgl_ctl_if``. The QR array has no datapath reset port, so its reset input is the AND of its reset register and the datapath reset.

Synthesis
---------

``make synth`` synthesizes each shipped build whole at the slow corner. The sign-off rule is the layout estimate of synthesis (wires, clock tree, port buffers) with every register-to-register path lengthened by 5 % of the period, at the unrelaxed clock of 2,713 ps. The slack under ideal clocks before repair is reported and not gated. Synthesis trades spare time for area, so the margin of the estimate stays small by its own choice.

Every port has a minimum and a maximum delay in this synthesis, ``rst_n`` included (see Reset). The target fails if a port that a path reaches has no timed path (``ports.rpt`` lists such ports), if a path from a reset register is untimed, or if a reset net misses its share of the period (``reset.rpt``).

In the runs of the README's table (``make synth-full`` at 43c6c44, ``make synth-noiter`` at 52f71ed and ``make synth-nolr`` at 43c6c44), the latest path of full and noiter by the estimate runs between two stages of the inverse square root in the swap loop of an engine, and that of nolr into the scaled words of the rotation. The worst slack of full under ideal clocks, -1,686 ps, is that of the inverse memory's address in the context store before repair: the select between the write address and the readback address drives the address pins of all its macros from one gate, which the estimate buffers. The LLR unit splits its pair differences at the clamp bit and clamps after the slot selection, because the noiter build missed the clock by 173 ps at 7a74aaf on the path from the scaled candidate metrics through the pair difference, rounding and clamp to ``pair_llr``.

Place and route
---------------

The design is far above the flow's guide of 40,000 cells, so ``make pnr`` takes it unit by unit. Each unit is synthesized alone and laid out by the stock flow with the router at the WC and BC corners, from one configuration (``syn/config.mk``), one constraint file (``syn/constraints.sdc``) and the unit table ``syn/pnr/units.mk``. A unit passes when every net is routed, the router reports no DRC violation, setup and hold slack are not negative at both corners with minimum and maximum delays on every port, and the routed netlist is proved equal to the unit's RTL. The README lists how each unit is cut and the figures of every run.

Reset check
~~~~~~~~~~~

Units with listed reset outputs also run their synthesized netlist from unknown values through reset, with every other input held low. The bench asserts ``rst_n``, or the resets that the unit's row names with their levels (the reduction engine's active-high ``reset`` in the Givens rotation, the swap loop, the final size reduction and the inverse square root). It checks the listed outputs in the last of 16 reset cycles and in 32 idle cycles after it. All 26 units with listed outputs left reset with them known in the release pass (``make pnr`` at 56e61b3).

The bench has known gaps:

* It holds the datapath reset of the stream and context units low, as the design does while ``rst_n`` is low, so the soft reset alone is not checked from unknown values.
* Its idle inputs never raise a valid, so the data outputs listed under a valid are not checked in any unit.
* A missing reset on a pipeline stage behind a reset one is hidden by the 16-cycle reset, although ``rst_n`` may be as short as two cycles.
* It cannot simulate a netlist that holds boxes, so ``out_valid`` of the internal QR units and of ``lll_engine`` is not checked. It was known after reset in the flat layouts of the QR units.

Blocks and abstracts
~~~~~~~~~~~~~~~~~~~~

A row of the unit table may hold other rows as blocks (``PNR_BLOCKS_unit``). Each block is laid out first and leaves an abstract, written by the flow's abstract step from its routed design: a LEF view and a Liberty timing model for each corner. The parent is synthesized with the block modules as black boxes timed by their WC models, placed with the blocks as macros and timed through their pins at both corners, where setup and hold slack must not be negative either. Its routed netlist is proved equal to its RTL with the blocks compared at their pins, and the boxes of the reference and the block instances of the netlist must be exactly those of the row. A parent passes only if its blocks pass, and it is still laid out on the abstract of a failed block.

Each level keeps one metal layer more than the level below it. A block without blocks routes up to M5 under the platform's block grid and has its power pins there, a block with blocks routes up to M6, and a unit at the top of the hierarchy uses every layer up to M7. A unit with blocks lays its grid by ``syn/pnr/pdn.tcl``, whose stripes of the next layer pass over each block and join its power pins. ``make pnr-UNIT`` first lays out the blocks that have no layout yet, and ``make pnr`` lays out every block before its parent.

Several rows may lay out one module with other parameters, such as the twelve internal units of the QR array. Synthesis and the equivalence reference of a parent name each block instance that is given parameters after its set of values (``tgl_qrd_unit__`` and a hash), and an instance without parameters keeps the module's name. Every such box must match exactly one block row with the same module and the same ``PNR_PARAMS``, compared as numbers, so a block row lists every parameter that the parent sets, also one at its default value. A box without a row or with two rows fails the parent before synthesis. The abstract of the matched row is copied into the parent's folder under the box name (LEF macro, Liberty library and cell, GDS top cell) and placed from there.

The block flow has these limits:

* Synthesis takes no timing model for a box named by its parameters, so it assumes the pin timing of such a box, and only the routed parent is timed through it.
* A parent reuses a block's layout without checking that it is newer than the block's RTL.
* Whether a unit is laid out as a block follows from the rows of ``PNR_UNITS``, so a call with another unit list can leave a block without its abstract.

Proofs and extraction
~~~~~~~~~~~~~~~~~~~~~

The flat layout of qrd_unit at 6ea2442 ran out of its proof budget of 3,600 s undecided in ``make pnr``, and passed in 3,627 s in a second attempt run by hand on the same routed netlist with a budget of 3,900 s. ``make pnr`` therefore gives each proof 7,200 s, which also covers units laid out side by side on a shared machine. Every proof leaves registers free rather than matched one to one. The proofs of egress, ctx, iter, lll_loop, ingress and several control units let unknown values of the reference match anything, and no proof cuts arithmetic. The split of the context store into ``tgl_ctx`` and ``tgl_ctx_readback`` was proved unchanged only at 8 PRBs per bank, because the full-size proof ran out of its budget, and simulation covers the full size. Both corners are timed on one extraction, and the DRC count is the router's own.

Final size reduction
~~~~~~~~~~~~~~~~~~~~

The final size reduction (lll_final) has 35,356 ports, the signal pins of its abstract (below), which inside ``tgl_lll`` are short wires to the engines. It is a block of the dispatch and holds no blocks, so it routes up to M5 and has its pins on M4 and M5, one at every track of each edge. That needs a die perimeter of about 1,700 um, so the unit is laid out at 18 % utilization. The block keeps the layer rule and has no pins on M6 and M7, because pins there would close the dispatch's own layers over the block and move its power pins to the layer that the dispatch uses for its top stripes.

Its ports take the delays of the engine logic that faces them instead of the 30 % shares, on a virtual clock that the router aligns with the unit's clock tree. ``make lll-final-budgets`` derives them. It synthesizes ``tgl_lll`` with the final size reduction as a box that is timed at its own pins, with no setup or output delay of its own and the input load of a port buffer (BUFx2) on each input, and takes the worst setup slack at each port group. An input group needs the latest arrival at its pins. An output group needs the time from its pins to the engines' flops, with their setup and the synthesis margin of 5 % of the period. Each figure is rounded up to 5 ps, and the target fails if ``syn/constraints.sdc`` gives a group less, or if a group has no timed pin. The engine's output register moves some of these needs by up to 95 ps, so ``syn/constraints.sdc`` gives each group at least the largest need of five runs of ``make lll-final-budgets``: at 6da3448 without the register, on the RTL of b093cc1 with it (the same target on a copy of the tree with that RTL), at b214ef0, with R in 18 bits in the final size reduction and the error mark in the engine, at fa8e267, with 18-bit engine words, 20 bits in the unit and the clean-up hand-over, and at a429c5d, with 16-bit ``T``, ``T^-1`` and multipliers. The timed pins are those of a429c5d, and the figures are in ps:

==============  ======  ==============  ========  ========  ========  ========  ========  ===================
Group           Kind    Timed pins      6da3448   b093cc1   b214ef0   fa8e267   a429c5d   constraints.sdc
==============  ======  ==============  ========  ========  ========  ========  ========  ===================
start           input   2 of 2          105       105       105       115       115       115
n               input   8 of 10         330       250       250       285       255       330
r               input   9,216 of 9,216  245       240       245       245       245       245
t               input   8,192 of 8,192  190       190       190       190       190       190
tinv            input   8,192 of 8,192  190       190       185       190       190       190
recip           input   768 of 768      145       145       145       145       145       145
done            output  2 of 2          445       445       480       510       480       520
overflow        output  2 of 2          250       240       250       275       255       290
degenerate      output  2 of 2          250       240       240       270       240       270
group_we        output  2 of 2          1,020     1,115     945       1,160     1,320     1,320
group_j         output  4 of 4          1,365     1,200     1,120     1,390     1,375     1,390
group_r         output  2,160 of 4,608  325       345       350       350       345       350
group_t         output  3,840 of 4,096  280       340       355       345       320       355
group_tinv_row  output  256 of 256      325       340       355       260       335       355
==============  ======  ==============  ========  ========  ========  ========  ========  ===================

group_j needs the most, because its row and column compares select every word of the write-back multiplexers. The synthesis places no wire between the blocks beyond its own estimate, so the figures hold only as far as the dispatch layout confirms them (Reduction dispatch).

The router puts a buffer on each input and output that is not constant (17,135 and 4,108 of them) and a tie cell on each constant output, and after global placement it moves many of these buffers to their pins. With R in 18 bits (deffaf8) detailed routing ended with 110 violations on M2 and M4 under the pins of the north edge, and a run at 17 % utilization still had 500 after 99 iterations. The row therefore keeps two free sites on each side of every cell in global and detailed placement (``PNR_PAD_SITES_lll_final``), so that the cells under the pins take more rows and leave room between them for the vias from the pins. A partial placement blockage along the edges cannot serve instead, because the tap and end cells lie under it and the placement check stops on them.

``make pnr-lll_final`` at 6149c83 (``PNR_CORES=2``), with 18-bit engine words, 20 bits inside and the output delays of fa8e267 above, passed with the padding:

=========================  ==========================
Figure                     Value
=========================  ==========================
Cells after synthesis      190,084 (15,375 registers)
Cells after layout         311,669
Utilization after layout   28.2 %
Setup slack at WC          120.9 ps
Hold slack at WC           40.1 ps
Setup slack at BC          994.3 ps
Hold slack at BC           9.8 ps
DRC violations             0
Unrouted nets              0
Proof                      equal, 221 s
Flow                       1,266 s, 6.2 GB
=========================  ==========================

* After layout the worst setup path at WC runs from the group index of the bypass (``next_j``) to the zero test of the next pivot (``f1_b_zero``).
* Global routing ended 4,563 tracks over, on gcell edges that all had free tracks, and detailed routing ended with no violation.
* The outputs were known after the engine's reset.
* The abstract has 24,986 signal pins on M4 and M5, with its power pins on M5.
* The row with 18-bit words inside and 16-bit engine words passed at 9b44848 with 302.7 ps and 45.8 ps of setup and hold slack at WC and 1,073.2 ps and 31.1 ps at BC.

We also tried to plan the pins for the dispatch, with each engine's inputs on the edge that faces it and the group outputs in the middle of the north and south edges (``make pnr-lll_final`` at 6bc80b3). The pin wire length estimate rose from 258,081 um to 7,462,618 um, because the unit's datapath takes both engines' words into the same logic, and global routing was still 1,781,227 tracks over after 7 of its 30 extra rounds. The pins are therefore left to the pin placer.

Its timing is repaired once more on the extracted routes, because in the layout at 40 % the repair before routing left one output 1.45 ps short of hold at BC.

Reduction engine
~~~~~~~~~~~~~~~~

lll_qrot, lll_qstore and lll_loop were laid out again as blocks of ``lll_engine`` at 3f0d264, each by ``make pnr-UNIT``, routed up to M5 under the platform's block grid, and they wrote their abstracts. Their proofs took 37, 61 and 182 s, and writing the timing models of both corners took about 1, 6 and 14 minutes.

``lll_engine`` (``make pnr-lll_engine`` at ba14159) was synthesized with the three blocks as boxes to 44,053 cells, of which 8,963 are registers. At 20 % utilization, with the swap loop placed in the middle by a script, it stopped in global routing with 376,316 tracks short on 258,020 gcell edges. The router names the channel between the swap loop and the Q store, which 5,097 nets must cross over 4,594 tracks. A first run at 40 % utilization, where the macro placer put the loop 16 um from the die edge, was 1,010,060 tracks short after 9 of its 30 rounds and was stopped. The loop's 11,050 pins lie on all four sides in an order chosen by its own layout, while the engine's arrays drive both these pins and the engine's matrix ports. The loop's pins should therefore be placed from the engine's floorplan, by side and in bus order, and the Q store kept away from the loop.

The release pass (``make pnr`` at 56e61b3) repeated the second attempt's floorplan under the 30 % shares. The engine was again synthesized to 44,053 cells, the clock tree repair left the unload path to ``out_data`` 988 ps short of setup at WC, and global routing stopped with 89,179 tracks short on 74,198 gcell edges after its 30 extra rounds, after 1,521 s of the flow. These are its best figures.

The first two attempts also gave the engine the port delays of the final size reduction, because the constraint file of those runs chose them by a port name that the engine shares. The constraint file chooses them by the design name. Under those delays, placement timed the unload path from the beat counter through the array multiplexer to ``out_data`` 1,031 ps short of setup at WC. A run under the 30 % shares at a47c68e (``make pnr-lll_engine``) left the same path 995 ps short after the clock tree repair, and hold 898 ps short at the header register, so the setup miss is the unit's own and needs an output register. Its global routing was still over by about 122,000 tracks after its extra rounds when these figures were taken, and the run has no final result.

Every ``out_*`` port of the engine leaves from a flop, and the unload path ends in the engine's output register (see Lattice reduction). The counter of the next beat's kind and index drives the array multiplexer and the ``unload_row`` input of the Q store directly, and ``out_ready`` is the ready of the output register. Each engine holds these registers for its unload:

=================  ====  ==========================
Register           Bits  Content
=================  ====  ==========================
``out_data``       512   beat
``out_hdr``        119   header of the context
``out_status``     11    reduction status
``out_kind``       3     kind of the beat
``out_index``      4     index of the beat
``out_last``       1     last beat of the context
``out_valid``      1     beat valid
``unload_kind``    3     kind of the next beat
``unload_part``    4     index of the next beat
=================  ====  ==========================

The header is registered with the beat because the engine's own header register takes the next context while a stalled last beat still waits.

The loop's pins are placed from the engine's floorplan. ``syn/pnr/lll_engine_plan.tcl`` gives each edge of the loop the array that it faces when the loop sits unrotated in the middle of the engine. The rows of R are split over the west and east edges, T takes the north edge by rows and T^-1 the south edge by columns, and each row or column lies beside the write buses that are indexed by it. The reciprocals, the displacement, the column-indexed swap buses of R and the rotation log take the rest of the edges. ``syn/pnr/lll_loop_pins.tcl`` runs just before the loop's pin placer (``PNR_PINS_unit``) and gives every word of 16 pins an ordered stretch of its edge in proportion to the pins on that edge, at a spacing of one track. The Q store and the Givens rotation sit in a corner of the engine. The blocks were laid out first:

==========  =======  =======  =====  ========  =======  ========  =======  ===  =====  ======
Unit        Commit   Cells    Util   WC setup  WC hold  BC setup  BC hold  DRC  Proof  Flow
==========  =======  =======  =====  ========  =======  ========  =======  ===  =====  ======
lll_qrot    e98c449  20,049   46 %   395 ps    44 ps    1,144 ps  16 ps    0    10 s   82 s
lll_qstore  e98c449  56,834   50 %   338 ps    72 ps    706 ps    17 ps    0    20 s   193 s
lll_loop    0d7f276  154,272  26 %   196 ps    50 ps    672 ps    16 ps    0    69 s   548 s
==========  =======  =======  =====  ========  =======  ========  =======  ===  =====  ======

Each ran by ``make pnr-UNIT`` with ``PNR_CORES=2``, routed every net and was proved equal to its RTL, and the loop's pins came out in the planned groups and order. The engine itself ran by ``make pnr-lll_engine`` with ``PNR_CORES=2``, one layout at a time on a machine shared with other layouts, on the RTL of b093cc1. It does not route in any of these runs:

===  =======  =====  ====  =======  ======  ========  =====  ===============================
Run  Commit   Loop   Util  Density  Layers  Core um2  Flow   Global routing
===  =======  =====  ====  =======  ======  ========  =====  ===============================
1    19e7c3c  block  20 %  0.6      M7      512,752   863 s  229,775 tracks over, stopped
2    99bfe2c  flat   35 %  0.6      M7      118,582   374 s  256,785 tracks over, stopped
3    e27cfc4  flat   30 %  0.3      M6      138,328   419 s  345,811 tracks over, stopped
4    973122a  flat   30 %  0.3      M6      138,328   339 s  245,025 tracks over, stopped
===  =======  =====  ====  =======  ======  ========  =====  ===============================

The density is that of placement, and the flow time ends where the router stopped. Synthesis gave 45,951 cells with the three blocks as boxes, 9,615 of them registers, and 138,233 cells with the loop flat (runs 2 and 4). Runs 1 and 2 came before the dispatch row, so the engine was the top of its hierarchy and routed up to M7. From run 3 on the engine is a block of ``lll`` and routes up to M6.

* Run 1 kept the loop as a block in the middle of a core of about 716 um. Global routing ended its 30 extra rounds 115,011 tracks over, with no edge short of free tracks, the tightest spot being 142 % near (499.3, 494.8) um at the north-east corner of the loop. The repair that follows added 18,149 buffers, the rerouting left 229,775 tracks over on 15,364 short edges, up to 395 % at the same corner, and the router stopped after 863 s of the flow. The clock tree repair had left setup 192 ps short at WC from the loop's outputs into a word of T.
* Run 2 laid out the loop flat beside the arrays, with the Q store and the rotation 10 um from the die edges in the south-east corner, and the engine's 16,164 ports at every track (28,756 places). The placer packed the cells at a density of 0.6 into part of the core, and global routing stopped in its 14th extra round with 29 % of the die over what detailed routing can fill, worst at 296 % near (330.6, 106.0) um, between the Q store and the die edge.
* Run 3 spread the cells at a density of 0.3 and kept the blocks 30 um from the die edges. Global routing stopped with 26 % of the die over, worst at 1,506 % near (338.6, 152.8) um at the north-east corner of the Q store.
* Run 4 also kept a ring of 10 um free of cells around each block (``PNR_HALO_unit``). Global routing stopped in its 10th extra round with 21 % of the die over, worst at 1,343 % at the same corner of the Q store.

Runs 3 and 4 also spend much of their room on hold buffers. The input ports have a minimum delay of 20 ps on the ideal clock, while the registers that they feed (the arrays, the header register and the Q store) are clocked through the engine's clock tree, so each such path misses hold by about the tree's latency. The clock tree repair inserted 41,221 hold buffers in run 3 and 41,335 in run 4, and still left hold 438 ps short at ``hdr[58]`` and 527 ps short at ``hdr[86]``. The release pass named the same miss at the header register.

The loop row keeps the pins of run 1, so that the engine can be laid out around it as a block again. No row holds the loop as a block, so it routes up to M7 as a unit of its own, and at 632e71c (``make pnr-lll_loop``) it passed with 145,032 cells at 24 % utilization, 345 ps and 41 ps of setup and hold slack at WC, 753 ps and 16 ps at BC, no DRC violation, its outputs known after reset and a proof of 58 s. Both hierarchies of runs 1 to 4 fail at the edges of their blocks, the loop's corners in run 1 and the Q store's corner in the flat runs, and runs 3 and 4 also carry the hold buffers of the input ports.

The arrays, the loop and the unload multiplexer form the core of the engine (``tgl_lll_core``, Lattice reduction), and the engine is laid out with the core, the Q store and the Givens rotation as blocks. The core is laid out flat as row lll_core, like the final size reduction. Its 16,344 ports set the die, so its pins take every track of M4 and M5 at 20 % utilization, and the pin placer puts each pin beside the flops that it reaches. The ports of the core and of the engine are timed on a virtual clock that the router aligns with the clock tree, as for the final size reduction, so the 20 ps minimum of an input is measured against the tree and not against the ideal clock. The reset stays on the clock. The Q store and the Givens rotation were copied from the layouts of e98c449 in the table above, whose RTL they keep. Laid out again for the runs below (``make pnr-lll_qrot`` and ``make pnr-lll_qstore`` at 22b5c11 and 4949ebe), they gave the same cells and slacks.

The core is laid out on the RTL of deffaf8, whose swap loop does not limit the row sum of ``T^-1``. Synthesis gave 135,886 cells, of which 17,789 are registers, and met the clock by 31 ps by its estimate, on the path from the Givens pair of the loop (``cg``) into its rotation products. The die is 314.1 um square.

The virtual clock of the ports has one latency for both corners, from the earliest arrival of the clock at BC to the latest at WC. An input is therefore launched at the BC latency and captured at the WC latency, some 250 to 300 ps later, and an output is captured at BC as late as at WC. Before repair about 18,000 endpoints miss hold, the registers behind the inputs at WC and the outputs at BC. Each repair before routing stops at its limit of buffers (about 38,000 after the clock tree and 45,000 after global routing), so the repair on the extracted routes has to finish the padding. Every run was made by ``make pnr-lll_core`` with ``PNR_CORES=2`` on a machine shared with other layouts:

===  =======  =======  =======  =====  ========  =======  ========  =======  ===  =====  =======
Run  Commit   Density  Cells    Util   WC setup  WC hold  BC setup  BC hold  DRC  Proof  Flow
===  =======  =======  =======  =====  ========  =======  ========  =======  ===  =====  =======
1    22b5c11  0.6      280,961  34 %   12 ps     -244 ps  518 ps    -153 ps  0    107 s  7,175 s
2    4949ebe  0.35     271,001  33 %   104 ps    9 ps     681 ps    5 ps     0    101 s  1,720 s
3    fa8e267  0.35     291,542  31 %   77 ps     27 ps    643 ps    13 ps    0    149 s  1,023 s
===  =======  =======  =======  =====  ========  =======  ========  =======  ===  =====  =======

* Run 1 placed the cells at the platform's density of 0.6. The flops of the arrays gathered under their pins in bands along the north and south edges, which the hold buffers filled to over 90 %, while most of the west half of the core stayed empty. The repair on the extracted routes ran 37 rounds and brought the endpoints short of hold from 6,866 to 1,172, but the worst stayed at -244 ps at WC, from ``group_t`` through one AND-OR gate into a word of T, where the rows had no room left for a buffer. At BC the outputs of the arrays (``tinv_mat``, ``r_mat`` and ``t_mat``) stayed up to 153 ps short.
* Run 2 spread the cells at a density of 0.35 (``PNR_DENSITY_lll_core``). Its clock tree came out at 520 to 529 ps at WC instead of 656 to 663 ps, the repair after global routing left -174 ps of hold slack instead of -271 ps, and the repair on the extracted routes met hold in 4 rounds. Global routing began 189,311 tracks over and ended 9,719 over, detailed routing ended with no DRC violation and every net routed, the outputs were known after the reset, and the routed netlist was proved equal to the RTL. The worst setup path at WC runs from ``n`` into a word of T. The abstract has 5,643 signal pins on M4 and 10,701 on M5.
* Run 3 is the core with 18-bit R words and the clean-up hand-over, with the settings of run 2 (149,557 cells after synthesis, 18,370 of them registers, and 4.9 GB). Its repairs inserted 42,354 hold buffers after the clock tree and 46,045 after global routing, detailed routing ended with no DRC violation and every net routed, the outputs were known after the reset, and the routed netlist was proved equal to the RTL. The worst setup path at WC runs from ``log_ready`` into a word of T.

In the runs below and up to 43c6c44 the engine placed the core in its north-west corner and the Q store and the Givens rotation in the south-east corner, below and east of the core, so that no straight route from a pin of the core to the die edge had to cross another block. Synthesis gave 882 cells, the three boxes among them. Both runs were made by ``make pnr-lll_engine`` with ``PNR_CORES=4``:

===  =======  ==============  ====  ========  =====  ================================================
Run  Commit   Channel to die  Util  Core um2  Flow   Result
===  =======  ==============  ====  ========  =====  ================================================
5    3fd93ca  30 um           30 %  404,340   104 s  global routing about 26,600 tracks over, stopped
6    300d558  80 um           26 %  466,441   356 s  routed, no DRC violation, timing fails
===  =======  ==============  ====  ========  =====  ================================================

* Run 5 stopped at the end of global routing with 0.9 % of the die over what detailed routing can fill, worst at 211 % near (30.8, 291.8) um, the south-west corner of the core, where the nets from the core's west and south pins meet in the narrow channel.
* Run 6 widened the channel between the core and the north and west die edges to 80 um. Global routing began 254,494 tracks over and ended 244 tracks over on gcell edges with free tracks. The layout has 74,895 cells at 27.3 %, every net routed, no DRC violation, and its netlist was proved equal to the RTL with the blocks compared at their pins in 1 s. Timing fails:

  ======  ==========  ==========
  Corner  Setup       Hold
  ======  ==========  ==========
  WC      -199.55 ps  -118.78 ps
  BC      461.64 ps   -82.34 ps
  ======  ==========  ==========

The worst setup path runs from ``in_valid`` through the write enable of the Q rows (``q_we``) to the Q store. It starts at 1,584 ps, the late latency of the virtual clock (770 ps) and the 30 % input share, takes about 410 ps of gates and buffers across the die to the south-east corner, and the Q store's model asks for 1,358 ps ahead of its clock. The worst hold misses are at the core's inputs from the final size reduction (``group_t`` among them). The virtual clock takes its early latency from the 274 register clock pins of the engine's own logic, while the core's model asks for about 184 ps of hold at these pins, which we take to be the tree inside the core, so such an input needs up to about 120 ps of delay. The repair after the clock tree inserted 14,232 hold buffers and the one after global routing 18,062, both stopped by the repair's buffer limit. The second repair found 5,290 endpoints short of hold. The engine therefore routes but does not pass. Its hold needs the tree inside the core counted in the early latency of the engine's ports, or the core padded against its own tree, and its setup needs the Q store nearer to the engine's load inputs.

The release pass (``make pnr`` at 95dddb0) laid the engine out again from the same RTL, constraints and scripts and gave the same cell count and the same slacks, so release 1.1 keeps this miss. A register on the Q store's write, with the rotation's ``loaded`` delayed to match, would take the Q store's 1,358 ps out of the input path. It delays the rotation of the Q rows by a cycle and can lengthen the preparation chain, which has no cycle to spare, so it was not made for the release.

The engine was laid out again on the core of run 2 above and on the layouts of the Q store and the Givens rotation, by ``make pnr-lll_engine`` with ``PNR_CORES=2`` on the RTL of b214ef0, which sets the header's error bit for a dropped final group. Synthesis gave 875 cells, 271 of them registers and the three boxes among them, and its estimate missed the clock by 1 ps on the reset into the core. The floorplan is that of run 6, with 43.0 um east and 141.9 um south between the core and the small blocks. Global routing began 211,917 tracks over and ended 135 over, and detailed routing ended with no DRC violation and every net routed. Run 7 had the row of run 6, and in run 8 timing is repaired again on the extracted routes (``PNR_ROUTED_HOLD_MARGIN_lll_engine``), because both repairs before routing stopped at their limit of buffers (14,493 and 18,294):

===  =======  =====  ========  =======  ========  =======  ===  ======  =====  =====
Run  Cells    Util   WC setup  WC hold  BC setup  BC hold  DRC  Routed  Proof  Flow
===  =======  =====  ========  =======  ========  =======  ===  ======  =====  =====
7    76,088   27 %   -464 ps   -58 ps   247 ps    -42 ps   0    yes     1 s    592 s
8    77,234   27 %   -461 ps   6 ps     248 ps    6 ps     0    yes     1 s    676 s
===  =======  =====  ========  =======  ========  =======  ===  ======  =====  =====

Both routed netlists were proved equal to the RTL with the blocks compared at their pins. In run 7 hold failed at the core's inputs from the ports (``in_kind`` and ``group_tinv_row`` among them) at WC, where the core's model asks for 193 ps of hold, and at BC on outputs from the engine's own registers (``final_start``). The repair on the extracted routes met hold at both corners in 3 rounds. Setup at WC still fails in run 8, on paths from the engine's inputs into its blocks:

* From ``in_kind`` through the decode of ``q_we`` to the Q store, 461 ps short. The virtual clock launches it at 1,724 ps, 910 ps of late latency and the 30 % share, because its late latency takes in the tree inside the core that the core's model gives. From the port on the north edge to the Q store's pin in the south-east corner its buffer, the decode and eleven repeaters take 673 ps, while the Q store's model asks for 1,361 ps ahead of its clock and leaves 212 ps.
* From ``in_valid`` through the decode of ``first_beat`` to the core, 319 ps short. The core's model asks for 1,220 ps ahead of its clock at ``first_beat`` and leaves 153 ps, which the port's buffer and the two AND gates of the decode nearly take up without any wire.
* From ``in_index`` to the Q store, 310 ps short.

The core and the Q store time these inputs at the full 30 % share in their own layouts, so whatever logic and wire the engine puts between its port and a block's pin must fit into the slack that the block's own paths leave. Moving the Q store towards the ports could shorten the first path, but no placement meets the second, so no further layout setting was tried. The engine needs these inputs registered in front of the blocks, or smaller input shares at the blocks' pins that face its logic.

The engine now registers every beat it takes, has a skid entry behind its output register and registers the Q row of the unload in front of the core (Lattice reduction), and it was laid out on the core of fa8e267 (run 3 of the core above) with the Q store and the Givens rotation of aa556f1:

* At 6149c83 (``PNR_CORES=2``, 1,946 cells after synthesis with the three boxes, 26 % utilization, 80 um channels), detailed routing stopped with 908 violations at the core's south-west corner, where the ``group_r`` pins of its south edge turn west to their ports. The worst setup paths before routing ran from ``out_ready`` to the core's ``unload_take`` (-278 ps) and from the Q store's unload row across the die to the core (-138 ps), and none from the beat inputs.
* With the skid entry, the Q row register and a west channel of 110 um, at 26 % and a pin at every track, detailed routing stopped with 349 violations, most between neighbouring pins on the north edge.
* The same RTL without the copies of the select routed with no violation at 26 % with a pin at every other track (108,185 cells, -0.85 ps and -211.1 ps of setup and hold slack at WC, 473.4 ps and -20.8 ps at BC) and at 24 % with a pin at every track (109,775 cells, 3.8 ps and -152.8 ps at WC, 476.1 ps and -90.4 ps at BC). Its worst setup path ran from ``skid_valid`` through the port select to ``out_data``, so the select takes three kept copies of ``skid_valid``. With the copies, 26 % and every other track left two shorts on M5 at pins of the core's south edge.
* At 7e4d8b9 (``PNR_CORES=4``, 24 % utilization, a pin at every track), the row routed with no DRC violation and every net routed, and the routed netlist was proved equal to the RTL. It has 109,869 cells at 25.7 % after layout, 3.0 ps and -255.4 ps of setup and hold slack at WC and 477.7 ps and -74.7 ps at BC, in a flow of 813 s with a proof of 2 s and 6.05 GB. Hold fails at WC at the core's inputs from the final size reduction (``group_j``, ``group_we``), where the core's model asks for about 160 ps of hold, and at BC at the engine's output ports. Both repairs before routing stopped at their limit of buffers, and the repair on the extracted routes did not close the gap.

The hold misses at WC are at the five inputs of the core that select its write-back (``group_j``, ``group_we``), which reach the core through one input buffer. At WC the virtual clock launches them at 873.6 ps for setup and at 325.9 ps for hold, and the core's model asks for 1,373.8 ps of setup and 155.3 ps of hold at these pins. With the 30 % share and the 20 ps minimum, such a path may take at most 102.5 ps for setup and must take at least 297.0 ps for hold, so no padding fits. The early latency lies below the clock of every register of the engine's own logic (841 to 973 ps at WC, 497 to 563 ps at BC). An early latency taken from these registers, a smaller share at these pins or a smaller need at the core's pins would open the window. At BC the misses are at ``r_mat`` from the core (48 ps) and at ``out_hdr`` through the select (5 ps), under the one latency for both corners.

Ports timed at each corner
~~~~~~~~~~~~~~~~~~~~~~~~~~

A virtual clock has one latency for all corners, so a port on it launches at the soonest arrival of any corner and is captured at the latest. That costs the core's inputs about 335 ps of hold between BC and WC, which is the miss above. The rows lll_core, lll_final and lll_engine therefore time their ports at each corner (``PNR_CORNER_PORTS_unit`` in ``syn/pnr/units.mk``). ``syn/pnr/corner_ports.tcl`` runs after the floorplan and again after the clock tree instead of the alignment of the virtual clock. It moves every port delay of the virtual clock onto the unit's own clock and measures it from the clock pins of the unit's own registers at each corner, the soonest of them for the launch of a hold check and the latest for setup, and the other way round for the capture of an output. This assumes that the neighbour of each port sits on a tree like the unit's own, which the layout of the dispatch must confirm.

The rows were first laid out this way on the RTL of dee9189, with 8-bit ``T`` and ``T^-1``, in build folders of their own. lll_core passed with 200,906 cells (156.3 ps and 31.1 ps of setup and hold slack at WC, 951.3 ps and 19.6 ps at BC) instead of 291,542 cells under the virtual clock, lll_final with 254,227 cells (164.6 ps and 57.5 ps, 934.5 ps and 24.3 ps), and lll_engine on that core passed with 63,640 cells, no DRC violation and the proof equal (118.8 ps and 45.4 ps at WC, 1,003.7 ps and 5.3 ps at BC, flow 984 s). So the hold miss of the engine at its core's inputs is closed by timing the ports at each corner.

The rows of the 16-bit transform were first laid out at 43c6c44 by ``make pnr-UNIT`` with ``PNR_CORES=3``, every block before its parent in one build folder. lll_loop takes 11 % and lll_core 14 % utilization for their 16,581 and 23,644 ports. The core came to a block about 445 um square, and the engine to a die about 960 um square at 24 %. The engine did not route:

* At 24 % with the channels of 7e4d8b9, global routing stopped 4,551 tracks over, worst at 118 % at the north-east corner of the core. After the clock tree the flow's estimate met setup by 17.1 ps and hold by 6.1 ps, so the hold miss of ``group_j`` and ``group_we`` did not come back.
* With a north channel of 110 um, global routing stopped 13,010 tracks over, worst at 175 % at the corners of the core.
* At 20 % utilization, which widens every channel around the blocks, global routing stopped 55,019 tracks over.

The core has 23,644 pins on its edges, against 17,372 with 8-bit words, and in both runs at 24 % the worst overflow lay at the corners of the core block, where the pins of the north and west edges had to spread along die edges twice their length inside the narrow channels. The engine now places its core in the middle of the die, with a channel of about 256 um on every side, and the Q store and the Givens rotation in the south-east corner, 10 um from the die edges and outside the core's shadow on both sides (``syn/pnr/lll_engine_blocks.tcl``). Each edge of the core then faces a die edge across a channel as wide as the others, and the engine's ports spread out from the core's pins to both sides. Laid out so at 25f0d40 (``make pnr-lll_engine``, ``PNR_CORES=3``) on the core, Q store and Givens rotation of that commit, global routing ended 5,137 tracks over on 0.1 % of the die, worst beside the west edge of the Q store, and the detailed router left no violation. The row passed with 71,256 cells, 68.99 ps and 15.82 ps of setup and hold slack at WC and 881.12 ps and 10.71 ps at BC, and the proof equal. The tightest slacks at the block pins were 98.27 ps of hold at WC and 10.79 ps at BC.

Reduction dispatch
~~~~~~~~~~~~~~~~~~

The dispatch of ``tgl_lll`` (row lll) holds the engine turns and the select of the engine in turn, and is laid out with both engines (lll_engine) and the final size reduction (lll_final) as blocks. The paths between an engine and the final size reduction then run through one layout and are timed through the blocks' models at both corners, so the port delays of the final size reduction are checked against the engines' own logic and the routes between them. The engines are M6 blocks and the final size reduction an M5 block, and the dispatch uses every layer up to M7.

``syn/pnr/lll_blocks.tcl`` places the final size reduction in the middle of the core and an engine on each of two opposite sides. The engine's pins toward the final size reduction lie where the engine's own layout put them, so the script counts them by the edge of the engine abstract that they sit on. The engines go east and west of the final size reduction, or north and south when more of these pins lie on the engines' north and south edges, and each engine is mirrored where its pins lie on the far edge. The free room is split so that each channel beside the final size reduction is twice as wide as the room at the die edge, and a ring of 10 um around each block stays free of cells. The core must be wider than the three blocks side by side, which sets its utilization of 30 % for an engine about 720 um square, our estimate from the engine's release floorplan. The script was tried on small stand-in abstracts in both arrangements, and it stops with an error when the blocks do not fit.

The release pass (``make pnr`` at 95dddb0) ran the row on the failing engine's abstract, as the block flow allows. It stopped there when the disk filled, and ``make pnr-lll`` at the same commit then took it through synthesis (678 cells, the three boxes among them), floorplan, block placement and placement on a die 1,880 um square at 31 % utilization. Timing-driven global placement ended with a worst slack of -6.6 ns and a wire length of 27.1 m, and the timing repair of the clock tree stage used up the machine's 23 GB of memory and was killed, so the row has no routed result.

The row was run twice more on the layouts of lll_final at ee5eac4 and of lll_engine on the RTL of b214ef0, by ``make pnr-lll`` with ``PNR_CORES=4`` and the machine otherwise idle. The first run stopped as at 95dddb0: the timing repair after the clock tree reached 24.4 GB within a minute and was killed. The second skipped the repairs after the clock tree and global routing (``PNR_SKIP_REPAIR_lll``). Its timing-driven global placement ended with a worst slack of -2.4 ns, the clock tree was built, and global routing stopped after 13 of its 30 extra rounds with 3,033,266 tracks over on 1,137,420 gcell edges. The router reports that 31,869 nets must cross the channel between the west engine and the final size reduction, where it counts 19,514 tracks. The side-by-side floorplan therefore cannot route, whatever the timing, and the dispatch needs a plan in which each engine's words meet the final size reduction along a longer edge, or a final size reduction split per engine.

Once the engine routed, we laid the row out twice at 25f0d40 with the final size reduction flat between the engines instead of as a block, so that its cells could spread toward the pins of both engines. Both runs were ``make pnr-lll`` with ``PNR_CORES=3`` on the engine layout of that commit, and both ended in the timing repair after the clock tree, which the machine's 23 GB could not hold:

* With the engines west and east of the middle at 35 % utilization, on a die about 2,314 um square, placement ended with a wire length of 48.9 m and the clock tree with a skew of 982 ps. The repair was killed at 24.3 GB after 1,327 s.
* With the engines south and north of the middle, the south engine mirrored so that the pins of both face the final size reduction, placement ended with a wire length of 41.0 m. The repair, limited to the worst 5 % of the failing endpoints, was killed at 24.35 GB less than two minutes into the clock tree stage.

Neither setting was kept, and the row stays as described above, with the final size reduction as a block and the repairs skipped. It was not laid out again on the engine of 25f0d40. Tens of thousands of nets join the engines to the shared final size reduction, 31,869 of them across one channel in the run with the repairs skipped, so we expect the row to route only with a final size reduction inside each engine or a narrower interface between them, which is a change of the architecture.

Before the release we took it through synthesis, floorplan, block placement, power grid and placement with a stand-in for the engine abstract, a macro 720 um square with the engine's 16,164 ports on M4 and M5 and a timing model without delays, and with the abstract of lll_final that had its pins where the pin placer put them. The core came to 1,965 um square, and the script placed the engines 59 um from the final size reduction. These figures test the row and its scripts, not the engine. Global routing of that trial began 5,870,937 tracks over. We take the cause to be the order of the pins, since each of the about 23,460 nets between the blocks runs between pins that the two abstracts placed without regard to each other. The pins of both blocks would have to face each other in one order for the dispatch to route, and the plan above for lll_final did not route inside the unit. The interface of about 14,900 pins between each engine and the final size reduction, of which the 6,286 group outputs reach both engines, is therefore the main risk of this row.

The engine's own layout also gives these ports the 30 % shares, while the final size reduction assumes the figures above (for example the R words at the pins 245 ps after the clock edge). The R, T and T^-1 flops are spread over the engine's die, so the engine should be laid out under output delays that match these figures, or the dispatch layout will show the difference as negative slack at the block pins.

QR array
~~~~~~~~

The internal units of the QR array were first laid out flat. Unit 0 passed at 6ea2442 only with the longer proof budget above, and unit 6 (``make pnr-qrd_unit6`` on the RTL of 7c83b6e) passed with a proof of 6,300 s on a machine loaded 25 to 40 deep. Most of a unit's proof goes to its six gain compensations, one of which alone took 512 s of CPU. Writing their constant products as sums of shifted copies made the proof of one gain compensation about three times faster, but not that of a routed unit, so the RTL keeps its products. Every internal unit holds its gain compensations as blocks of two rows, gain_comp_addend (two instances) and gain_comp_plain (four), which list every parameter that the unit sets. Both were laid out at 90fe85d up to M5 and wrote their abstracts, with proofs of 579 s and 101 s. The boundary cell holds one of each and keeps them flat, because its flat proof takes minutes and its reset check stays.

All twelve internal units passed ``make pnr-UNIT`` at 90fe85d, run two at a time on two cores each. Each unit's six boxes were matched to the two rows, counted alike in the reference and in the synthesized and routed netlists, and compared at their pins, and the proofs took 34 to 43 s. The slack at the block pins was not negative at either corner, and its worst figures over the twelve units were 409 ps of setup and 44 ps of hold at WC and 19 ps of hold at BC, on paths into the blocks. The flow of a unit took 123 to 172 s up to M6, and writing its abstract about 1 to 2 minutes more. The abstract is a macro 110 um square with 3,238 pins on M4 and M5.

``qrd`` (``make pnr-qrd`` at 90fe85d, with the boundary cell and the reciprocal laid out again as blocks up to M5 at the same commit) was synthesized with its 14 blocks as boxes to 32,378 cells, of which 8,309 are registers, and every box was matched to its row. At 30 % utilization the core is 510,164 um2, about 714 um square, for 153,618 um2 of cells and blocks. The clock tree repair left setup 168 ps short at WC by its estimate, at the ``unit_x`` pins of the units, which take the outputs of every other unit across the die. Global routing with the blocks under M7 was 1,475,731 tracks short in its first routes and 211 tracks short on 206 gcell edges after its 30 extra rounds. After the repair that follows it, the incremental routing left the die too crowded, all nets were routed anew, and the router stopped on its congestion limit after 1,481 s of the flow, so ``qrd`` has no figures. The router names the edge of the boundary cell (``u_boundary``), which 2,336 nets must cross over 1,943 tracks. The boundary cell is a macro 63 um square with 1,797 pins, and its direction and negate words reach every unit. The run also counted 2 % of the die over what detailed routing can fill, up to 154 % near (535.8, 308.9) um. Before a second attempt, the boundary cell should be given a larger die or a channel of its own, and the broadcast words a register stage or a placement of the units around their sources. Pins of the unit and boundary abstracts were reported without a timing arc, among them ``out_col[3]`` of units 0 to 2 and ``lag_second[0]`` of the boundary cell, so no path through these pins would be timed in the parent.

The second attempt ran in the release pass (``make pnr`` at 56e61b3). The boundary cell was laid out at 20 % utilization, which gives its pins more edge, and every block of ``qrd`` was placed with a halo of 8 um. ``qrd`` was synthesized to 32,350 cells of its own, 8,309 of them registers, on a core of 522,933 um2, global routing converged with 116 tracks over and no edge short, and detailed routing finished with no DRC violation. The routed netlist was proved equal to its RTL with its 14 blocks compared at their pins. Setup at WC was 197 ps short on paths from ``rst_n`` to the row registers of the array input, which cross the die through a chain of repair buffers and 40 hold buffers in series, and 194 ps short on paths into the ``unit_x`` pins of the internal units. Hold at both corners and setup at BC were met. These were its best figures on the release RTL.

The blocks below are laid out on the RTL of 75c63b5, which has the register stages of the array (see QR array). They were laid out two at a time on two cores each: gain_comp_addend and gain_comp_plain by ``make pnr-UNIT`` at e98c449, nr_recip by ``make pnr-nr_recip`` at ce5932a, and the boundary cell and the twelve internal units by ``make pnr-layout-UNIT`` at 8ca6be0. Every net was routed with no DRC violation, every proof was equal, and the boundary cell and the reciprocal left reset with their outputs known. All passed:

================  ======  ===========  ========  =======  ========  =======  =======
Row               Cells   Utilization  WC setup  WC hold  BC setup  BC hold  Proof
================  ======  ===========  ========  =======  ========  =======  =======
gain_comp_addend  1,322   44 %         220 ps    29 ps    1,082 ps  19 ps    355 s
gain_comp_plain   815     44 %         267 ps    64 ps    1,115 ps  38 ps    108 s
nr_recip          2,793   42 %         404 ps    38 ps    1,612 ps  23 ps    16 s
qrd_boundary      12,868  23 %         256 ps    62 ps    690 ps    25 ps    314 s
qrd_unit          18,123  43 %         319 ps    64 ps    1,439 ps  27 ps    12 s
qrd_unit1         18,880  43 %         303 ps    60 ps    1,396 ps  26 ps    11 s
qrd_unit2         20,126  44 %         281 ps    52 ps    1,417 ps  24 ps    12 s
qrd_unit3         18,248  43 %         312 ps    54 ps    1,499 ps  27 ps    16 s
qrd_unit4         19,388  44 %         273 ps    61 ps    1,528 ps  29 ps    23 s
qrd_unit5         18,952  43 %         252 ps    59 ps    1,315 ps  27 ps    24 s
qrd_unit6         18,387  43 %         272 ps    62 ps    1,523 ps  26 ps    13 s
qrd_unit7         17,749  43 %         325 ps    59 ps    1,465 ps  27 ps    13 s
qrd_unit8         17,150  43 %         350 ps    58 ps    1,435 ps  27 ps    12 s
qrd_unit9         19,670  44 %         360 ps    55 ps    1,510 ps  23 ps    12 s
qrd_unit10        18,143  43 %         307 ps    57 ps    1,477 ps  26 ps    12 s
qrd_unit11        16,909  42 %         368 ps    59 ps    1,472 ps  27 ps    12 s
================  ======  ===========  ========  =======  ========  =======  =======

The flow of a row took 35 to 89 s. The worst slack at the block pins over the twelve units was 767 ps of setup and 132 ps of hold at WC and 57 ps of hold at BC. A unit's abstract is 104 to 106 um square, with 3,139 inputs, of which only 890 to 2,585 have a timing arc in its WC model. Unit 0, for example, reads 448 of the 1,400 bits of ``row_x``, 112 of the 672 bits of ``unit_x`` and 60 of the 596 bits of ``token_pipe``. The others stay pins, and the parent routes and buffers them all.

``qrd`` places its blocks by ``syn/pnr/qrd_blocks.tcl`` on a grid of four by four slots the size of a unit, with equal channels between the slots and at the core edge. Unit 0 feeds ten units and the boundary cell, and the directions, row words and tokens reach every unit, so unit 0 and the boundary cell take two of the four middle slots. The own logic has the other two, with the reciprocal in the middle of the slot above the boundary cell. The other eleven units take the ring in an order that keeps every unit within three slots of the units that feed it. Both attempts on the RTL of 75c63b5 were synthesized with the 14 boxes matched to their rows, to 29,276 cells of the own logic, of which 7,935 are registers:

=========================  ============================  ============================
Attempt                    ``make pnr-qrd`` at 8ca6be0   ``make pnr-qrd`` at 5e78a75
=========================  ============================  ============================
utilization, die           35 %, 648 um                  32 %, 677 um
channels                   45 um                         51 um
free ring slot             north, above the own logic    east, beside the boundary
hold buffers before route  14,074                        12,655
global routing             9,380 tracks over             154 tracks over
repair after it            103,857 buffers               112,395 buffers
after the repair           148 % at (483.4, 329.5) um    149 % at (310.1, 632.7) um
flow                       550 s                         516 s
=========================  ============================  ============================

In both attempts global routing converged with every edge within its tracks, and the repair that follows it then buffered about 82,000 and 87,000 nets. It counted some 65,000 nets into or over the blocks whose edges were too slow for their pins. The incremental routing that followed stopped on the router's congestion limit, so neither attempt has routed figures. In the first attempt the router named the channel between units 10 and 7, where the output buffer sat and the 512 nets of ``prep.data`` left for the east edge (3,419 nets over 3,941 tracks). The second attempt left that slot free, and its crowding moved to the north edge by units 4 and 3.

Timing did not limit these attempts. The layout of the second attempt after clock tree synthesis, timed by hand with placement parasitics (not by a make target), met setup by 126 ps and hold by 74 ps at WC, and setup by 613 ps and hold by 0.7 ps at BC. Its worst setup paths run from ``mat.valid`` to ``out_hdr`` and the row registers, and no reset or ``unit_x`` path is among them. The clock tree reaches the registers about 620 ps late at WC, while the ports have a minimum delay of 20 ps, so each input path was padded with hold buffers in series.

Routing ``qrd`` needs fewer wires into the units or more room for them. The RTL can connect to each unit only the row words, x words and token taps that its schedule reads and tie the others in ``tgl_qrd``, which removes about half of the units' wired inputs. On the layout side, the die of 714 um at 30 % is the only one on which ``qrd`` has routed, and the repair after global routing adds the buffers that overflow it.

The third attempt (``make pnr-qrd PNR_CORES=4`` at 7fe05b1, with the blocks of the second) took the masked inputs (see QR array) and times the ports of ``tgl_qrd`` on a virtual clock that follows the array's clock tree, with the same 30 % and 20 ps delays. We chose 30 % utilization for the most room in the channels. Global routing converged, the repair after it inserted 33,415 buffers in 30,247 nets, and the incremental routing left one edge a track over. Detailed routing finished with no DRC violation, and the routed netlist was proved equal to its RTL with the 14 blocks compared at their pins.

==============================  ===========================
Figure                          ``make pnr-qrd`` at 7fe05b1
==============================  ===========================
cells, with the 14 blocks       146,311
utilization                     32 %
hold buffers at the clock tree  19,699
WC setup, hold                  -6 ps, 62 ps
BC setup, hold                  720 ps, -70 ps
DRC violations                  0
routed, proof                   yes, equal
synthesis, flow, proof          16 s, 328 s, 11 s
==============================  ===========================

Both misses are the one path from ``rst_n`` to ``mat.ready``, which is ``rst_n`` AND the row accept, without a register. ``mat.ready`` is timed on the virtual clock, whose latency spans both corners (320 ps at WC setup, 756 ps at BC hold), while ``rst_n`` keeps its delays on the real clock. The hold check at BC then asks for 736 ps on the path, and the hold buffers in series that it took push it 6 ps past setup at WC. The other worst paths met, by 322 ps of setup at WC (``mat.valid`` to the row registers) and 29 ps of hold at BC (along ``token_pipe``). The path needs one clock for both ends, either ``mat.ready`` on the real clock or ``rst_n`` on the virtual one.

A fourth run (``make pnr-qrd PNR_CORES=4`` at aa7070e, with the same blocks, floorplan and constraints) took ``mat.ready`` from the reset registers of the array instead of ``rst_n`` (see QR array), so no path runs from the reset port to the ready port. It passed:

==============================  ===========================
Figure                          ``make pnr-qrd`` at aa7070e
==============================  ===========================
cells, with the 14 blocks       144,113
utilization                     32 %
WC setup, hold                  307 ps, 59 ps
BC setup, hold                  765 ps, 27 ps
DRC violations                  0
routed, proof                   yes, equal
synthesis, flow, proof          16 s, 352 s, 7 s
==============================  ===========================

Its 14 blocks are the layouts listed above, made on the RTL of 75c63b5, whose units and boundary are those of aa7070e.

On the RTL of 75c63b5 no path from ``rst_n`` reaches a row register in one cycle, and the ``unit_x`` pins and row words of a unit feed only a select in front of a register (see QR array).

Paths across units
~~~~~~~~~~~~~~~~~~

STATUS[6:4] is computed in the register unit from the wait and seq outputs of the three ingress sides and the held state of m_llr. These leave ingress and egress from registers and so show the cycle before. The register unit keeps the oldest job's seq and rescore count one cycle late as well, and forms the code without a register in front of the read data register, so a read returns the code of the cycle before its AR handshake (STATUS in ``doc/interface.rst``). Every path into the code starts at a flop of ingress, egress or the register unit.

Other paths cross ingress or egress without a flop on their way into the register unit:

* the ``advance`` of every job table client, which channel ingress and egress form from the s_ch and m_llr handshakes, and RE ingress from the table's valid and the room of the iterative pass
* the ``re_out`` and ``job_done`` events of egress, from the m_llr handshake

Only the synthesis of the whole design times them whole, by its own wire estimate, and no single layout holds them. Each unit's layout times its part against port shares that assume an input at 30 % of the period, while an ``advance`` or event can leave its unit as late as 70 %, so the unit budgets do not add up to a check of the whole path. Their ``rst_n`` term comes from the unit's reset register. The port reset does not reach them, because the handshake gates of ``tgl_top`` drive only output ports (see Reset). ``tgl_top`` holds only the reset registers, those gates and the AND of the datapath reset, so it has no row.

The layouts of ingress, egress and the register unit passed on this RTL at 14c1620 (``make pnr-ingress``, ``make pnr-egress`` and ``make pnr-regs``, with the four ingress sides by their own rows). None of the worst paths that the layout check reports runs through the registers of the wait and seq outputs. The worst setup path of ``tgl_ingress`` at WC (166 ps) runs from ``rst_n`` to ``job_ch.advance`` without a flop, and that of egress (311 ps) from ``ctl.drain_req`` to ``rescored.ready``. A timing query run by hand on the same routed designs, and not by a make target, gave these worst slacks on the paths into the wait code:

=========================================  ========  =======  ========  =======
Path                                       WC setup  WC hold  BC setup  BC hold
=========================================  ========  =======  ========  =======
ingress, into its 36 wait and seq flops    1,323 ps  77 ps    1,651 ps  38 ps
egress, into the ``llr_held`` register     1,540 ps  103 ps   1,747 ps  50 ps
register unit, from the ``evt`` inputs     753 ps    91 ps    1,360 ps  34 ps
=========================================  ========  =======  ========  =======
