Interface specification
=======================

Tangelo-MIMO detects up to 8 spatial layers from up to 16 receive ports per resource element (RE) and emits 8-bit max-log LLRs. The block has one clock (``clk``, 368.64 MHz) and one synchronous active-low reset (``rst_n``). It is controlled through an AXI4-Lite register file. Work is given to it as jobs, each of which names a range of PRBs on one DMRS occasion, and the data arrives on two AXI4-Stream inputs: one for channel matrices and one for REs. Results leave on one AXI4-Stream output.

All number formats, the detection algorithm and its rounding are in the numerics note (doc/numerics.rst). This note covers what is seen at the ports and registers.

Ports
-----

==================  =====  ======  ===========================================================
Port                Dir    Width   Description
==================  =====  ======  ===========================================================
clk                 in     1       clock
rst_n               in     1       synchronous reset, active low
s_axil_awvalid      in     1       AXI4-Lite write address
s_axil_awready      out    1
s_axil_awaddr       in     12
s_axil_awprot       in     3       ignored
s_axil_wvalid       in     1       AXI4-Lite write data
s_axil_wready       out    1
s_axil_wdata        in     32
s_axil_wstrb        in     4
s_axil_bvalid       out    1       AXI4-Lite write response
s_axil_bready       in     1
s_axil_bresp        out    2
s_axil_arvalid      in     1       AXI4-Lite read address
s_axil_arready      out    1
s_axil_araddr       in     12
s_axil_arprot       in     3       ignored
s_axil_rvalid       out    1       AXI4-Lite read data
s_axil_rready       in     1
s_axil_rdata        out    32
s_axil_rresp        out    2
s_ch_tvalid         in     1       channel matrices
s_ch_tready         out    1
s_ch_tdata          in     256
s_ch_tlast          in     1
s_re_tvalid         in     1       REs
s_re_tready         out    1
s_re_tdata          in     256
s_re_tlast          in     1
s_apr_tvalid        in     1       a priori LLRs of a rescore job
s_apr_tready        out    1
s_apr_tdata         in     256
s_apr_tlast         in     1
m_llr_tvalid        out    1       LLRs
m_llr_tready        in     1
m_llr_tdata         out    256
m_llr_tkeep         out    32
m_llr_tlast         out    1
m_llr_tuser         out    9       [7:0] job tag, [8] error
irq                 out    1       level, active high
==================  =====  ======  ===========================================================

The ports and their packing are the same in every build. A build without the iterative pass holds ``s_apr_tready`` low.

Streams
-------

Every complex word on a stream is 32 bits, with I in ``[15:0]`` and Q in ``[31:16]``, both S4.11. Entry ``n`` of a beat sits at ``tdata[32n+31:32n]``. Stream ports follow AXI4-Stream. An input stream takes beats only for a job in the job table. A beat presented before its job is pushed is held by the source and taken as the first beat of that job once the job is pushed.

Channel stream (s_ch)
    Each matrix is 17 beats. The header beat carries the noise variance ``sigma^2`` in ``[15:0]`` (U2.14), and the other bits are ignored. Beats 1 to 16 carry one receive port each, port ``k`` in beat ``k+1``, with layer ``j`` in entry ``j``. ``tlast`` is high on beat 16. Entries for ports at or above the job's port count, and for layers at or above its layer count, are ignored. Matrices are sent in job order and, within a job, for PRBs in ascending order.

RE stream (s_re)
    Each RE is two beats: ports 0 to 7 in the first and ports 8 to 15 in the second, port ``k`` in entry ``k mod 8``. Ports at or above the job's port count are ignored. A job's REs are sent in the order symbol, then subcarrier ascending over the job's PRBs, so the 12 REs of a PRB are consecutive. ``tlast`` is high on the second beat of the job's last RE.

A priori stream (s_apr)
    Used only by rescore jobs of the iterative pass. It carries the a priori LLRs of the job's REs in NR layer order, in the packing of ``m_llr`` (see Store and rescore jobs), with ``tlast`` on the job's last beat.

LLR stream (m_llr)
    Every RE starts on a new beat. Its ``L * Qm`` LLRs follow in NR order, layer-major with ``Qm`` bits per layer, byte ``n`` of the RE at ``tdata[8n+7:8n]`` of its first beat for ``n < 32`` and of its second beat otherwise. An RE takes one beat when ``L * Qm <= 32`` and two beats otherwise. ``tkeep`` marks the bytes that hold LLRs. ``tlast`` is high on the last beat of a job, and ``tuser[7:0]`` carries the job's tag on every beat. ``tuser[8]`` is described under Errors. The LLRs are signed, in quarters of a nat, and a positive value favours bit 0. Layers are in the NR layer order of the channel matrix, so the layer permutation of the detector is not visible.

The output is never reordered. REs leave in the order they came in, jobs leave in the order they were pushed, and a job's beats are contiguous. The sink can hold ``m_llr_tready`` low for any time. ``m_llr_tvalid`` and the beat stay stable until the beat is taken.

Jobs
----

A job covers one DMRS occasion of an allocation. The host writes the job registers and then writes ``JOB_PUSH``. The push is validated and, when valid and the job table has room, the job is appended. The job table holds 512 jobs. A job stays in the table until its last beat has left ``m_llr``.

A detect job consumes ``PRB count`` matrices from s_ch and ``PRB count * 12 * symbols`` REs from s_re, and emits that many REs on m_llr. Jobs are served strictly in push order on each stream. A job's channel matrices may arrive before, during or after the previous job's REs, and the block prepares them as soon as their contexts are free.

Contexts and banks
    Each matrix is prepared into a context, addressed by the job's bank (0 or 1) and the PRB. A context is FREE, BUSY while it is prepared, or READY. It records the job that owns it. A matrix claims its context only when the context is FREE, so s_ch stalls while an earlier job still owns it. REs of a PRB are detected only with a READY context owned by their own job. When a job's last RE has been detected, every context the job owns returns to FREE. Jobs that follow each other should use alternate banks, because a job on the same bank and PRBs as the one before it waits until that job has finished detection. Reusing a bank is always correct.

Store and rescore jobs
    In a build with the iterative pass, a detect-and-store job (pass type 1) is a detect job that also writes each RE's candidate list into the candidate window of 2,048 REs, at ``(window base + n) mod 2048`` for its RE ``n`` (numerics note, Candidate window). A rescore job (pass type 2) consumes no matrices and no REs. It reads the window entries ``(window base + n) mod 2048`` for ``n`` below ``PRB count * 12 * symbols``, takes the a priori LLRs of each RE from s_apr, and emits the rescored LLRs of every RE on m_llr, in its place in job order. It needs no context and no bank, so it runs while other jobs prepare and detect in both banks. Its layer count and modulation must be those of the store job that wrote the entries, and they set the packing of its s_apr beats and of its output. Each RE takes K and the permutation from its window entry. The descriptor's ports, K and bank are not used, but they are validated like those of any job.

    A rescore job starts reading once every earlier store job has written its last entry. A store job is held at RE admission while an earlier rescore job that has not finished reading overlaps its window range (ranges taken modulo 2,048), and s_re takes none of its beats while it is held. A store job whose range does not overlap is admitted at once.

    Output leaves in job order, and the block holds at most 64 detected REs of later jobs while a rescore job waits. The host must therefore deliver a rescore job's a priori LLRs without waiting for more than the first 64 REs of the jobs pushed after it to be accepted, and without waiting for any of their output. s_re takes no RE of a store job that overlaps the window range of the waiting rescore job, nor of any job after it, until the rescore job has read its entries, so the host must not wait for those REs. STATUS shows which stream the oldest job waits on (s_apr for a rescore job that waits for a priori LLRs).

    An a priori beat carries the LLRs of one RE in the packing of m_llr for the rescore job's ``L`` and ``Qm`` (one beat when ``L * Qm <= 32``, else two). The bytes above ``L * Qm`` are ignored. ``tlast`` is high on the job's last beat. An early ``tlast`` leaves the missing REs without a priori LLRs. They are output as erasures (every LLR 0, ``tuser[8]`` set), and ``APR_EARLY_LAST`` is set. A late ``tlast`` drops the beats up to and including it and sets ``APR_LATE_LAST``. Both also set ``tuser[8]`` on the job's last beat.

Rules for the host
    * Send a job's matrices and REs only after its push was accepted.
    * Queue the store jobs of a transport block before its rescore jobs.

Descriptor validation
    A push is rejected, with ``ERROR.DESC_INVALID`` set, when any of these holds: ``PRB count`` is 0, ``first PRB + PRB count > 273``, ``symbols`` is 0 or above 14, ``layers`` is 0 or above 8, ``ports`` is 0 or above 16, ``layers > ports``, ``K`` is 0 or above 8, the pass type is 3, the pass type is store or rescore in a build without the iterative pass, or a store or rescore job covers more than 2,048 REs (``PRB count * 12 * symbols``). The window wraps at 2,048. A push with the table full is rejected with ``ERROR.TABLE_FULL``. A push while a soft reset runs or before the restart that follows it is rejected with ``ERROR.PUSH_BLOCKED``, which it sets alone. Otherwise an invalid descriptor sets DESC_INVALID alone, and TABLE_FULL is set only for a valid one. A rejected job is not queued, and the host must not send its beats.

Registers
---------

Registers are 32 bits wide at 4-byte aligned addresses. Address bits [1:0] are ignored. Writes honour ``wstrb``. A read or write of an address not in the table returns ``SLVERR``, and such a read returns 0. A write to an RO register returns ``OKAY`` and changes nothing. Fields not listed read as 0 and ignore writes.

=======  ============  ======  ==========  =====================================================
Offset   Name          Access  Reset       Description
=======  ============  ======  ==========  =====================================================
0x000    ID            RO      0x54474C4D  identifier (``TGLM``)
0x004    BUILD         RO      see below   [0] reduction present, [1] iterative pass present, [31:16] PRBs per bank
0x008    CTRL          RW      0           [0] SOFT_RESET, [1] RESTART, both write 1 to act and read 0
0x00C    STATUS        RO      0x00000004  see below
0x010    ERROR         W1C     0           sticky error bits, see below
0x014    EVENT         W1C     0           [0] JOB_DONE
0x018    IRQ_ERR_EN    RW      0           one enable per ERROR bit, [11:0]
0x01C    IRQ_EVT_EN    RW      0           one enable per EVENT bit, [0]
0x020    JOB_PRB       RW      0           [8:0] first PRB, [24:16] PRB count
0x024    JOB_CFG       RW      0           [3:0] layers, [8:4] ports, [13:12] modulation, [19:16] K, [21:20] pass type, [24] bank, [31:28] symbols
0x028    JOB_LLL       RW      0x00000010  [7:0] swap cap
0x02C    JOB_WIN       RW      0           [10:0] window base
0x030    JOB_TAG       RW      0           [7:0] tag
0x034    JOB_PUSH      WO      0           any write pushes the job, whatever its wstrb, reads return 0
0x038    JOB_LAST      RO      0           [8:0] table slot of the last accepted job, [31] set once a job was accepted
0x040    CNT_RE_IN     RO      0           REs admitted to detection
0x044    CNT_RE_OUT    RO      0           REs whose last beat left m_llr
0x048    CNT_MATRIX    RO      0           matrices that claimed a context
0x04C    CNT_JOB_DONE  RO      0           jobs whose last beat left m_llr
0x050    CNT_LLL_CAP   RO      0           contexts whose reduction reached its swap cap
0x060    CTX_ADDR      RW      0           [8:0] PRB, [9] bank, [15:12] field, [27:16] word
0x064    CTX_DATA      RO      \-          the context word at CTX_ADDR
0x068    CTX_STATE     RO      \-          [1:0] state of the context at CTX_ADDR, [24:16] owning slot
=======  ============  ======  ==========  =====================================================

BUILD reads 0x01110003 in the full build, 0x01110002 in the build without reduction and 0x01110001 in the build without the iterative pass.

The job registers are shadows. A push copies all of them into the job table at once, and they keep their values, so a host changes only what differs between jobs. Modulation is 0 for QPSK, 1 for 16-QAM, 2 for 64-QAM and 3 for 256-QAM. The pass type is 0 for detect, 1 for detect and store, 2 for rescore. The counters are 32 bits and wrap.

``CNT_RE_IN`` also counts the erasures that an early TLAST puts in place of a job's missing REs, the RE that it cuts short included, and it never counts an RE of a rescore job, which does not pass detection. ``CNT_RE_OUT`` counts the REs of every job, rescored REs and erasures included. The closing beat of a job that a soft reset closes (see Resets) counts in neither ``CNT_RE_OUT`` nor ``CNT_JOB_DONE`` and sets no ``JOB_DONE``, and the job's REs that left before it stay counted.

STATUS
    ``[1:0]`` phase (0 running, 1 draining, 2 in soft reset, 3 flushing), ``[2]`` job table empty, ``[3]`` job table full, ``[6:4]`` what the oldest job waits on (0 nothing, 1 s_ch, 2 s_re, 3 s_apr, 4 a context, 5 m_llr), ``[25:16]`` number of jobs in the table.

    The wait code reports on the oldest job in the table. While that job still has input to take, the code names what it waits on, or is 0 when it waits on none of them. When the oldest job waits on s_ch, or on a context for one of its matrices, that code is given ahead of a wait on s_re. Once it has taken all its input, the code is 5 while ``m_llr`` holds a beat that is not taken, and 0 otherwise. A rescore job reads 5 as well while it still has a priori LLRs to take and ``m_llr`` holds a beat, unless it waits on ``s_apr``, because its a priori beats are then stopped only by the held output. The tail of an ``s_apr`` packet that ended late is dropped before the next job's beats, so a rescore job waits on ``s_apr`` (3) while the dropped beats are awaited. A detect job has taken all its input once its last matrix has been received and its last RE admitted to detection, and a rescore job once the a priori LLRs of its last RE have been taken (or replaced by erasures after an early ``tlast``).

    A read returns the wait code of the cycle before its AR handshake (the cycle in which ``ARVALID`` and ``ARREADY`` are both high), and the other fields as they stand in the handshake cycle. The code of a cycle follows from the state of the units and from ``TVALID`` and ``TREADY`` of the streams in that cycle. A job waits on a stream in a cycle in which that stream's TREADY is high and its TVALID low. While draining, every TREADY is low, and the code takes s_ch and s_re as idle and s_apr by its TVALID alone. The code is 0 for a cycle in which the block is in reset (``rst_n`` low in that cycle or in the one before) or the datapath is in soft reset (phase 2). The wait states reach the register file from registers in ingress and egress, and the read data register samples the code without a further register, so those registers add no delay to a read.

ERROR
    ``[0]`` DESC_INVALID, ``[1]`` TABLE_FULL, ``[2]`` PUSH_BLOCKED, ``[3]`` RE_EARLY_LAST, ``[4]`` RE_LATE_LAST, ``[5]`` CH_EARLY_LAST, ``[6]`` CH_LATE_LAST, ``[7]`` APR_EARLY_LAST, ``[8]`` APR_LATE_LAST, ``[9]`` LLL_CAP, ``[10]`` LLL_OVERFLOW, ``[11]`` LLL_DEGENERATE. A bit is set by its event and cleared by writing 1. An event in the same cycle as the clearing write leaves the bit set.

``irq`` is high while any ERROR bit and its enable, or any EVENT bit and its enable, are both set. It comes from a register, so it rises and falls one cycle after the bits and enables that drive it.

Context readback
    ``CTX_DATA`` returns 32-bit word ``word`` of field ``field`` of the context at (bank, PRB). Values are those of the numerics note in two's complement where signed. A 16-bit value fills its half and an 8-bit value its byte, and a wider value sits in the low bits of its word. Bits of a word that hold no value read 0, and so do the words and fields that the table does not list and every word of a PRB at or above 273.

    =====  ===========================  ================================================================
    Field  Content                      Words
    =====  ===========================  ================================================================
    0      rotation rows ``Q``          ``16r + k`` holds ``Q[r][2k]`` in ``[15:0]`` and ``Q[r][2k+1]`` in ``[31:16]``
    1      tree data                    ``16l + i`` holds ``nr[i][l]`` in ``[15:0]`` for ``i < l``, and ``16l + 15`` holds ``r2[l]`` in ``[15:0]``, ``zmin_l`` in ``[23:16]`` and ``zmax_l`` in ``[31:24]``
    2      LLR data                     0 the permutation with ``perm[k]`` in ``[3k+2:3k]``, 1 ``sigma^2``, 2 ``1/sigma^2``, and ``16 + 8i + b`` (16 to 143) holds ``T[i][2b+m]`` in ``[16m+15:16m]``
    3      rotation data                0 to 15 the displacement ``d``, 16 to 31 ``recip_i``
    4      ``T^-1``                     ``8i + b`` (0 to 127) holds ``Tinv[i][2b+m]`` in ``[16m+15:16m]``
    5      reduction status             0 holds ``swaps`` in ``[7:0]``, CAP in ``[8]``, OVERFLOW in ``[9]``, DEGENERATE in ``[10]``
    15     state                        0 holds the state in ``[1:0]`` and the owning slot in ``[24:16]``
    =====  ===========================  ================================================================

    In a build without the reduction, ``T`` reads as the identity, and fields 4 and 5 read as the identity and 0. ``CTX_STATE`` is fetched the same way as field 15. A read of ``CTX_DATA`` or ``CTX_STATE`` completes once the word has been fetched, and ``RVALID`` follows its AR handshake by at most 64 cycles while detection loads contexts. The fetch uses ``CTX_ADDR`` as it stands at the read's AR handshake, which is the value that a read of ``CTX_ADDR`` accepted in that cycle returns. A ``CTX_ADDR`` write has taken effect by the cycle in which its write response becomes valid, so a host that waits for the response before the read always reads at the new address.

    Readback of a context that is BUSY or FREE returns whatever the store holds, which for a context not written since reset is the memories' start contents. The owning slot of a FREE context is that of its last owner, or 0 if it has had none since the last reset or soft reset.

Concurrent requests
-------------------

* A write acts in the cycle before its write response becomes valid, and "the same cycle" below means that cycle.
* The write and read channels of AXI4-Lite are served independently. When a read and a write of the same register are accepted in the same cycle, the read returns the value before the write.
* A push and an ERROR clear in the same cycle are independent. A push that is rejected sets its ERROR bit even when the same cycle clears it.
* A job that leaves a full table frees its slot in the next cycle, so a push in the same cycle is rejected with ``ERROR.TABLE_FULL``.
* A JOB_DONE event in the same cycle as the write that clears ``EVENT.JOB_DONE`` leaves the bit set, as for ERROR.
* A context is released and claimed in separate cycles. A matrix that finds its context owned by a job that is being released this cycle claims it in a later cycle.
* When several counters or ERROR bits change in one cycle, all changes take effect.
* s_ch and s_re are independent. The order in which matrices and REs of different jobs arrive across the two streams is free, within the rules for the host above.

Errors
------

===============================================  ===================================================================
Case                                             Outcome
===============================================  ===================================================================
invalid descriptor, table full, push blocked     not queued, ERROR bit
s_re TLAST early (before the job's last RE)      the RE that TLAST ends, when it lacks its second beat, and the job's missing REs are output as erasures (every LLR 0), RE_EARLY_LAST
s_re TLAST missing on the job's last RE          the following beats up to and including the next TLAST are dropped, RE_LATE_LAST
s_ch TLAST early                                 the matrix is padded with zero rows, CH_EARLY_LAST
s_ch TLAST missing on beat 16                    beats up to and including the next TLAST are dropped, CH_LATE_LAST
s_apr TLAST early or late                        as for s_re, APR_EARLY_LAST or APR_LATE_LAST
unmapped register address                        SLVERR, reads return 0
===============================================  ===================================================================

``tuser[8]`` is set on every beat of an erased RE, on every beat of an RE whose context is marked in error, and on the last beat of a job that had a framing error on any stream, or of a detect or store job with an RE on a context marked in error. A context is marked in error when its matrix had a framing error, when its lattice reduction did not make a group of a clean-up or of its final size reduction, or when a swap of the reduction saturated its displacement (``doc/numerics.rst``, Lattice reduction, Status). Framing recovers at every TLAST, so the next job is correct.

An erased RE of a store job writes an erasure mark into its window entry instead of a candidate list. A rescore job outputs LLR 0 with ``tuser[8]`` set for every RE whose entry carries the mark, so the lists of an older transport block left in the window are never rescored as if they were current.

A noise variance of zero is valid. It gives no regularization and the saturated 1/sigma^2, so the LLRs are large but follow the numerics note like any others.

Resets
------

``rst_n`` resets the whole block and is synchronous. It must be held low for at least two cycles. The block registers ``rst_n`` once, so the logic behind the ports leaves reset one cycle after ``rst_n`` is high again. If ``rst_n`` is high from cycle ``n`` on, the block accepts transfers from cycle ``n + 1``. In every cycle in which ``rst_n`` is low, and in cycle ``n``, every ``tready``, the AXI4-Lite ``awready``, ``wready`` and ``arready``, and ``m_llr_tvalid``, ``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq`` are low. These outputs are gated with ``rst_n`` itself, so no transfer takes place while ``rst_n`` is low. A beat that a source keeps presenting through ``rst_n`` is not dropped: the block takes it after the reset as the next beat of its stream, in the job that the host pushes after the reset.

Soft reset is started by writing 1 to ``CTRL.SOFT_RESET``. It resets the datapath, the job table and the valid bits of the candidate window, and keeps the configuration registers (the job shadows, the interrupt enables, ``CTX_ADDR``), ``ERROR``, ``EVENT`` and the counters. It runs in three phases that STATUS shows:

1. Draining. Draining starts in the cycle in which the response of the SOFT_RESET write becomes valid. The input streams stop accepting beats. A beat presented on ``m_llr`` stays until it is taken. If a job's output is open (some of its beats have left and its last has not), one more beat closes it, with ``tlast`` high, ``tkeep`` all zero, ``tuser[8]`` high and the job's tag.
2. Soft reset. The datapath and the job table are held in reset for 16 cycles. Every ``tready`` is low and ``m_llr_tvalid`` is low.
3. Flushing. s_ch and s_re, and s_apr in a build with the iterative pass, accept every beat and drop it, and pushes are rejected with PUSH_BLOCKED. The host stops its sources, waits for the beats they still present to drain, and writes ``CTRL.RESTART``. The block then runs normally with an empty job table.

``JOB_LAST`` keeps the slot of the last job accepted before the soft reset, and the first job accepted after the restart takes slot 0.

Flushing exists because a source may be presenting a beat when the soft reset starts, and AXI4-Stream does not allow it to withdraw that beat. Without the flush, the stale beat would be taken as the first beat of the next job. The register interface stays available throughout a soft reset. A write of ``SOFT_RESET`` while one runs has no effect, and so has a write of ``RESTART`` outside the flushing phase.

Performance
-----------

=======================================================  ========================
Figure                                                   Requirement
=======================================================  ========================
REs detected per second, 8 layers, 16 ports, 64-QAM,     at least 91.7 M
K = 8, random channels, no backpressure
last s_re beat of an RE to the last m_llr beat of it,    at most 224 cycles
context resident
last s_ch beat of a matrix to its context READY,         at most 1,024 cycles
at the default swap cap of 16
matrices, at the default swap cap of 16                  one every 336 cycles
=======================================================  ========================

Detection runs at one RE every 4 cycles whatever the job parameters, and the RE path has one latency for every layer count, K, modulation and data. Detection keeps this rate while matrices arrive at most one every 336 cycles and every matrix has its last s_ch beat at least 1,100 cycles before the first s_re beat of its PRB (``make test``, top_full_matrix_lead). The latency of an RE as defined above still varies in two ways. An RE of one m_llr beat (``L * Qm <= 32``) ends one cycle earlier than an RE of two, because its last beat is its first. An RE whose last s_re beat is taken while earlier REs wait for admission waits for its own admission slot as well, so REs sent back to back take longer than an RE that finds the input idle.
