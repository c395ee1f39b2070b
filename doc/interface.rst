..
   ==========================================================================
   interface.rst : ports, registers, descriptor and record
   ==========================================================================

=====================================
Springbok-ACQ Interface Specification
=====================================

The engine is delivered in two builds with one register map. The receiver
build ``sbk_top_rx`` captures front-end samples into two on-chip snapshot
slots. The offload build ``sbk_top_ax`` reads snapshots from memory over a
128-bit AXI4 master. Software loads code sets, submits job descriptors to
one of four contexts and reads one record per job.

1. Ports
========

1.1 Common ports
----------------

Both builds have the core clock, its reset, the APB4 slave and one
interrupt per context. Every reset is synchronous and active low.

.. table:: Common ports

   ================ ===== ====== ===========================================
   Port             Dir   Width  Description
   ================ ===== ====== ===========================================
   core_clk         in    1      Core clock, 600 MHz
   core_rst_n       in    1      Core reset, at least 8 core cycles
   psel             in    1      APB4 select
   penable          in    1      APB4 enable
   pwrite           in    1      APB4 write
   paddr            in    16     APB4 byte address
   pwdata           in    32     APB4 write data
   pstrb            in    4      APB4 write strobes, ignored
   pprot            in    3      APB4 protection, ignored
   pready           out   1      APB4 ready
   prdata           out   32     APB4 read data
   pslverr          out   1      APB4 error
   irq              out   4      Interrupt per context, level, active high
   ================ ===== ====== ===========================================

1.2 Receiver build
------------------

The receiver build adds the front-end clock domain.

.. table:: Receiver ports

   ================ ===== ====== ===========================================
   Port             Dir   Width  Description
   ================ ===== ====== ===========================================
   fe_clk           in    1      Front-end clock, 20.46 MHz
   fe_rst_n         in    1      Front-end reset, at least 8 front-end cycles
   fe_valid         in    1      Sample present this front-end cycle
   fe_i             in    4      In-phase code ``cI``
   fe_q             in    4      Quadrature code ``cQ``
   ================ ===== ====== ===========================================

1.3 Offload build
-----------------

The offload build adds a full AXI4 master. Every read uses ARID 0, INCR
bursts of 16 beats of 16 bytes (ARLEN 15, ARSIZE 4), 256-byte aligned. At
most 16 bursts are outstanding, and RREADY stays high while the core is out
of reset. The write channels carry the result rings of section 2.5, one
INCR burst of 8 beats of 16 bytes per record (AWID 0, AWLEN 7, AWSIZE 4,
AWCACHE 0011, AWPROT 0, every WSTRB bit set), at most one burst at a time.
WVALID does not wait for AWREADY, and AWVALID does not wait for WREADY, so
the slave may take the address and data channels in either order. BREADY
stays high while the core is out of reset, and BRESP bit 1 marks a failed
write.

.. table:: Offload ports

   ================ ===== ====== ===========================================
   Port             Dir   Width  Description
   ================ ===== ====== ===========================================
   m_axi_ar*        out   \-     arvalid, arid[3:0], araddr[39:0],
                                 arlen[7:0], arsize[2:0], arburst[1:0],
                                 arlock, arcache[3:0], arprot[2:0],
                                 arqos[3:0]
   m_axi_arready    in    1
   m_axi_r*         in    \-     rvalid, rid[3:0], rdata[127:0],
                                 rresp[1:0], rlast
   m_axi_rready     out   1
   m_axi_aw*        out   \-     awvalid, awid[3:0], awaddr[39:0],
                                 awlen[7:0], awsize[2:0], awburst[1:0],
                                 awlock, awcache[3:0], awprot[2:0],
                                 awqos[3:0]
   m_axi_awready    in    1
   m_axi_w*         out   \-     wvalid, wdata[127:0], wstrb[15:0], wlast
   m_axi_wready     in    1
   m_axi_b*         in    \-     bvalid, bid[3:0], bresp[1:0]
   m_axi_bready     out   1
   ================ ===== ====== ===========================================

Byte ``i`` of a read beat is the sample at address ``araddr + 16 beat +
i``. Beat ``b`` of a ring write carries record words ``4b`` to ``4b + 3``,
word ``4b + i`` in bytes ``4i`` to ``4i + 3``, least significant byte
first.

2. Registers
============

2.1 Access rules
----------------

Registers are 32 bits wide at word-aligned byte addresses. Every access
completes with PREADY, and an access that the engine must refuse completes
with PSLVERR and changes nothing, except that a refused submission sets
SUBMIT_STATUS (section 2.6). Reads of unmapped addresses return 0
without error, and writes to them and to read-only registers are ignored.
PSTRB and PPROT are ignored, and address bits 1:0 are taken as 0.

The number of wait states depends on the access, as listed below. A read
returns the register's value in the cycle before PREADY.

.. table:: Wait states

   ================================================= =========================
   Access                                            Wait states
   ================================================= =========================
   Write outside the context blocks                  1
   Write to a context block                          2
   Read of a register or of an unmapped address      2
   Read of the ring window (receiver build)          4
   CODE_DATA write                                   2, or more while a frame
                                                     reads the code store
   CAPTURE write                                     2 or more, until the
                                                     ingest answers
   SUBMIT write                                      2 or more, until the
                                                     scheduler answers
   ================================================= =========================

A CODE_DATA or CAPTURE write that is refused without asking the unit
behind it (a code set named by a queued job, a release of a slot named by
a queued job, a capture into a slot outside the context's partition, any
capture in the offload build) completes after 1 wait state with PSLVERR.
A CODE_DATA write past word 324 completes after 1 wait state and writes
nothing, and the word address still advances, wrapping from 511 to 0.

The code store is single-port, so a CODE_DATA write waits while a replica
or noise-code frame reads it. Such a frame is fed to the FFT in one frame
time (``N/4`` cycles, 8,192 at full size) unless the FFT is held meanwhile
through the interlock of the unit specification (section 5.2), which
lengthens the wait by the hold. The whole APB waits with the write.

A SUBMIT write to a context with an ABORT still pending is offered to the
scheduler only after the scheduler has taken the abort, so an abort never
flushes a job submitted after it.

2.2 Global registers
--------------------

The global registers sit at the bottom of the map.

.. table:: Global registers

   ======= ============ ===== ===============================================
   Offset  Name         Type  Fields
   ======= ============ ===== ===============================================
   0x000   ID           RO    0x53424B41
   0x004   BUILD        RO    [7:0] log2 N, [15:8] log2 W max, [16] build
                              (0 receiver, 1 offload)
   0x008   STATUS       RO    [3:0] context has a job running, [4] any job
                              running, [11:8] context held by a ring error,
                              [15:12] context's ring full, [16] a ring write
                              in progress
   0x00C   CODE_SEL     RW    [3:0] code set, [24:16] word address
   0x010   CODE_DATA    WO    Writes the addressed code word and advances
                              the word address
   0x014   IRQ_STATUS   W1C   [3:0] the context's ring write ended, with
                              the record written or failed
   0x018   IRQ_ENABLE   RW    [3:0] interrupt enables, reset 0
   0x01C   VERSION      RO    [7:0] minor 0, [15:8] major 1
   0x040   CONTROL      RW    [3:0] counter clear per context, reads 0,
                              [8] interrupt master enable, reset 1
   ======= ============ ===== ===============================================

ID, VERSION and BUILD identify the block and its build. Writing 1 to
bit ``c`` of CONTROL clears the counters of context ``c`` (RECORD_COUNT,
SLOT_COUNT, BIN_COUNT, HYPOTHESES and ACCESSES), and an event counted in
the same cycle counts after the clear. Bit 8 of CONTROL gates every
interrupt output at once.

A ring write ends in the cycle in which the write response is taken
(BVALID and BREADY high) in the offload build, and in the cycle in which
the last record word is written into the ring RAM in the receiver build.
RING_HEAD, RING_ERROR and IRQ_STATUS take the record from the second cycle
after that end, and the record counters (RECORD_COUNT, BIN_COUNT,
HYPOTHESES and ACCESSES) from the fourth. A CONTROL clear whose setup phase
is no later than the cycle after the end comes first, so it leaves
RECORD_COUNT at 1 and the other record counters at the record's own
fields. A clear whose setup phase is later comes second and leaves the
record counters at 0.

A code set is written as 325 words. Words 0 to 319 hold primary chips
``32w`` to ``32w + 31`` in bits 0 to 31, words 320 to 323 hold secondary
chips 0 to 127, and word 324 holds the secondary length in bits 6:0. A chip
bit of 1 stands for -1. A CODE_DATA write to a set that an allocated queue
entry of any context names completes with PSLVERR and changes nothing,
because a later context switch transforms the set's replicas again.

2.3 Capture registers
---------------------

The capture registers exist in the receiver build. In the offload build
they read as 0 and writes to CAPTURE complete with PSLVERR.

.. table:: Capture registers

   ======= ============= ===== ==============================================
   Offset  Name          Type  Fields
   ======= ============= ===== ==============================================
   0x020   CAPTURE       WO    [1:0] slots (01 slot 0, 10 slot 1, 11 both
                               joined), [5:4] context, [8] release
   0x024   SLOT_STATUS   RO    [1:0] slot 0 state, [3:2] slot 0 owner,
                               [5:4] slot 1 state, [7:6] slot 1 owner,
                               [8] joined, [9] front-end linked
   0x028   SLOT0_FIRST   RO    Front-end count of slot 0's first sample
   0x02C   SLOT1_FIRST   RO    Front-end count of slot 1's first sample
   0x030   DROPPED       RO    Front-end samples dropped
   ======= ============= ===== ==============================================

Slot states are 0 free, 1 capturing and 2 valid. The owner field of a
free slot holds its last owner. A capture write starts a capture into the
named slots for the named context. It completes with PSLVERR and changes
nothing when it names no slot, when a named slot is outside the context's
SLOT_PART, when a named slot is not free, when another capture is still in
progress (of any context, the same one included) or when the front end is
not linked. Only one capture runs at a time, so a capture can be refused
for as long as another lasts, which is up to about 22 ms for a joined
capture at full size. PSLVERR carries no cause, and software reads
SLOT_STATUS to find it.

A release write frees the named slots. It completes with PSLVERR and
changes nothing when it names no slot, when a named slot is free or owned
by another context, or when an allocated queue entry names a named slot.
The partition is not checked on a release, so a context can free its slots
after its partition has been narrowed. A release that names a slot still
capturing also ends that capture, and every slot of the capture that is
not yet valid becomes free, whether named or not. A release of either slot
of a joined capture while slot 0 fills therefore frees both. A slot of the
capture that is already valid stays valid unless it is named, and a joined
capture whose valid slot 0 is released goes on into slot 1 as an 11 ms
capture. An accepted release clears the joined bit.

The front-end count numbers the samples seen on ``fe_valid`` since the
front-end reset ended. The first sample present at or after the first
front-end clock edge that samples ``fe_rst_n`` high is numbered 0.

DROPPED is counted in the front-end domain. It counts the samples seen on
``fe_valid`` that were not stored because the link was down or the sample
FIFO was full, so it also counts the samples dropped during a core reset.
A core reset leaves it, and only the front-end reset clears it (section 5).

A capture fills each named slot with ``SLOT_SAMPLES`` consecutive samples
(225,280 at full size), and a joined capture fills slot 0 and then slot 1
with no gap. The first sample arrives after the write's setup phase begins
and at most 16 front-end samples later, and SLOTn_FIRST reports which one
it is. The
slot then becomes valid.

2.4 Context registers
---------------------

Each context ``c`` has a block at ``0x100 + 0x100 c``.

.. table:: Context registers

   ============ =============== ===== ========================================
   Offset       Name            Type  Fields
   ============ =============== ===== ========================================
   0x00 - 0x3C  DESC0 - DESC15  RW    Descriptor staging words
   0x40         SUBMIT          WO    Any write submits the staged descriptor
   0x44         SUBMIT_STATUS   RO    [3:0] status of the last submission,
                                      [15:8] job number of the last accepted
   0x48         QUEUE           RO    [2:0] allocated entries, [4] running,
                                      [5] held by a ring error, [6] abort
                                      pending
   0x4C         ABORT           WO    Any write requests an abort of the
                                      running job and a flush of the queue
   0x50         SETUP           RW    [3:0] weight, reset 1, 0 serves as 1,
                                      [8] high priority, reset 0
   0x54         RECORD_COUNT    RO    Records of the context whose ring
                                      write ended, written or failed
   0x58         TIMEOUT         RW    [23:0] job timeout in units of 1,024
                                      core cycles, 0 for none, reset 0
   0x5C         CODE_PART       RW    [15:0] code sets of the partition,
                                      reset 0xFFFF
   0x60         SLOT_PART       RW    [1:0] snapshot slots of the partition,
                                      reset 0x3, read-write in both builds
                                      and used by the receiver build
   0x64         WINDOW_FIRST    RW    [27:0] first 4 KB page of the
                                      partition's AXI window (address bits
                                      39:12, offload build), reset 0
   0x68         WINDOW_LAST     RW    [27:0] last 4 KB page of the window,
                                      reset 0xFFFFFFF
   0x6C         RING_BASE_LO    RW    Ring base address [31:7] in bits 31:7,
                                      reset 0 (used by the offload build)
   0x70         RING_BASE_HI    RW    [7:0] ring base address [39:32],
                                      reset 0
   0x74         RING_SIZE       RW    [3:0] log2 of the ring's entries,
                                      reset 0
   0x78         RING_HEAD       RO    [15:0] records written, modulo 2^16,
                                      reset 0
   0x7C         RING_TAIL       RW    [15:0] records read by software,
                                      modulo 2^16, reset 0
   0x80         RING_ERROR      W1C   [0] a ring write failed, [1] another
                                      failed while bit 0 was set, [15:8]
                                      job number of the first
   0x84         SLOT_COUNT      RO    Slots issued, noise passes and bins,
                                      retries included
   0x88         BIN_COUNT       RO    Sum of record word 1 bits 7:0
   0x8C         HYPOTHESES      RO    Sum of record word 5
   0x90         ACCESSES        RO    Sum of record word 6
   ============ =============== ===== ========================================

Setup, timeout and partition registers may be written at any time. A
partition is checked at submission, and SLOT_PART also at a capture write
(section 2.3). A new weight or priority applies from the next slot
decision. Job numbers count the context's accepted submissions modulo 256,
from 0 after the core reset.

The counters wrap modulo 2^32, and they are cleared by the core reset and
by CONTROL. The record counters add a record's fields at the end of its
ring write as section 2.2 gives it, whether or not the write failed.
SLOT_COUNT counts every slot that the sequencer takes. A discarded bin is
run again, and the later bins of its job that the sequencer has already
taken are cut and counted again when they run. How many are cut depends on
timing, and it is at most 7, because at most 8 slots of a job are issued
ahead of its last bin outcome.

An ABORT write completes at once and sets the context's abort request,
which QUEUE bit 6 shows until the scheduler takes it. Requests of several
contexts are taken lowest context first. Further ABORT writes to a context
whose request is pending add nothing.

2.5 Result rings
----------------

Every record is written to the context's result ring, one 128-byte entry
of 32 words per record, in the order of section 4. The ring holds
``2^RING_SIZE`` entries, and record ``r`` of the context goes to entry
``r mod 2^RING_SIZE``. RING_HEAD counts the records written and RING_TAIL
the records that software has read, so the ring holds ``RING_HEAD -
RING_TAIL`` records modulo 2^16, and it is full when that is at least its
size. A RING_TAIL write that puts the tail past the head therefore leaves
the ring full, never empty.

In the offload build entry ``e`` lies at byte address ``RING_BASE + 128 e``
and is written as one AXI4 burst of 8 beats. The address wraps modulo
2^40 and is not checked against the context's window. In the receiver
build the rings are on chip and hold at most 8 entries (RING_SIZE above 3
serves as 3), and word ``w`` of entry ``e`` of context ``c`` reads at
``0x1000 + 0x400 c + 0x80 e + 4 w``. Writes to that window are ignored, and
in the offload build it reads as 0. The core reset does not clear the
entries, so an entry holds a record only between RING_TAIL and RING_HEAD.

Records are written one at a time, in the order in which the datapath ends
the jobs except for a parked record (below), so every context's records
reach its ring in queue order. The queue entry of a job is freed when its
ring write ends, or when its record is parked. RING_HEAD advances
once the entry is completely written, at the time given in section 2.2, so
an entry read after RING_HEAD has moved past it holds the new record. The context's interrupt status bit is set at the same time. A context whose ring is full keeps its next record
and gets no slot until software advances RING_TAIL, and the other contexts
go on. The scheduler ends a job only when the context's ring has an entry
for its record, counting a record being written as holding an entry.
A record can still reach the registers with no entry free, when software
moved RING_TAIL back or wrote a smaller RING_SIZE after its job ended. Such
a record is parked. It leaves the datapath, so the other contexts go on
and its queue entry is freed, and it is written once software has made
room. RING_HEAD, the interrupt status bit and the counters change only
when it is written. A context has at most one record parked, and the
parked record counts as holding an entry, so no further job of the
context ends before it is written.

A write response with an error latches the job number in RING_ERROR, frees
the queue entry, sets the interrupt status bit and holds the context,
while RING_HEAD does not advance and the next record goes to the same
entry. A held context gets no slot and ends no job until software clears
RING_ERROR. Writing 1 to bit 0 clears bits 1:0, and bits 15:8 keep the job
number until the next failure that finds bit 0 clear. A failed write while
bit 0 is set keeps the first job number and sets bit 1. Every
job that ends is thus reported once, by its ring entry or by RING_ERROR,
even after a full ring.

RING_BASE and RING_SIZE apply from the next record whose write starts.
Software should change them only while the ring is empty and no job of the
context is queued. A smaller size with records still unread leaves the
ring full until software has read down to the new size.

2.6 Scheduling
--------------

Contexts share the datapath in slots, where a slot is the noise pass of a
job or one Doppler bin. At every slot boundary a context with the high
priority bit and a job ready is served first, contexts taken in turn among
several. The other contexts share slots by deficit round robin. A context
receives exactly its weight in slot credits when its turn comes, spends
one credit per slot and keeps the turn while it has credits and a job.
Credits left when the turn moves on are dropped, and a context whose queue
empties loses its credits. A held context, or one whose ring has no room
for its next record, is skipped. A context with credits whose next slot is
not ready yet keeps the turn. This covers the time while its last bins
commit, while its ended job waits to pass its record to the registers, and
while its next queued job begins. Meanwhile the first context after it in
turn order that has weight 1 and a ready slot other than the last of its
job takes its next turn early, unless another early turn is still
outstanding. The early turn gives the context one slot, and the turn passes
over it the next time it comes round. Otherwise the slot waits for the
holder. A context gives up its early turn when its queue empties, or when
it is the only context ready once the holder has stopped waiting.

With four backlogged contexts weighted 4:2:1:1 and every context ready,
the slots repeat in the order 4, 2, 1, 1, and every 64-slot window holds
exactly 32, 16, 8 and 8 slots. At these weights an early turn moves one
slot forward by less than a round, and each window still holds every
context's share to within one slot, in any order of the weights among the
contexts. At other weights the bound can be exceeded by a fraction of a
slot (at 2:1:1:1 a window can hold 14 slots of a weight-1 context against
a share of 12.8).

While a priority job is ready, no bin of another context is offered to the
sequencer. A priority job that has been accepted but cannot issue yet holds
the slot boundary in the same way, and the sequencer waits empty. This
covers the time while the job is read from the queue and while the last
job of its context commits its bins and passes its end to the registers.
After an abort followed by a new submission it also covers the time while
the FLUSHED records of the aborted queue are written, one at a time. The
same holds while a running priority job has bins left. Strict priority
therefore also covers the priority context's own job boundaries. The other
contexts get no slot while the boundary is held, and their timeouts keep
counting. A held priority context, or one whose ring has no room, holds
nothing.

A bin of another context that the sequencer holds ahead of the running
slot (a speculative bin) is killed as soon as a priority job is ready or
holds the boundary, and a bin offered before that is killed as soon as the
sequencer takes it. The priority job is offered once the running slot has
left the sequencer, so it starts within one slot. The killed bin runs
again later, its context gets the credit back and keeps the turn, because
priority slots do not move the turn. SLOT_COUNT counts such a bin once
when the sequencer took it and again when it runs.

Several priority contexts with a slot ready are served one slot each, in
context order starting after the last priority context served. A priority
job that has begun and waits for its first slot goes ahead of that order,
and of several such jobs the one that began first is served first. Jobs
begin one at a time in 5 cycles each, priority contexts first and the
lowest context first among those waiting. A job of a context with no
running job therefore begins within 20 cycles of its acceptance, and
priority jobs accepted further apart than that begin in the order of their
submissions. A speculative bin of a priority context is killed for the job of
another priority context in the same way as a bin of any other context.
The first of several priority jobs therefore starts within one slot of its
submission, and each later one at the slot boundary after the first slot
of the one before it.

A priority job submitted while the last bin of its own context's running
job is taken begins only once the peak unit has taken that job's end, and
its noise pass then waits for an empty sequencer. It starts about 2.7
slots after its submission (``top_ax_priority_queued_start``). This case
misses the one-slot start of the requirements and is listed as a known
failure.

Abort ends the running job of the context with ABORTED and writes one
FLUSHED record for every entry behind it, in queue order. A timeout ends
the job with TIMEOUT when more than ``1024 TIMEOUT`` core cycles have
passed since its first slot was issued. The timeout is counted on a
1,024-cycle tick, so the job is stopped at most ``1024 (TIMEOUT + 1)``
cycles after its first slot. Once the last bin of a job has committed,
neither a timeout nor an abort applies to it, and the job ends OK even
when its record then waits for ring room. An abort or a timeout is taken
in the cycle in which it occurs, and the job's kill is broadcast at once,
even when the record must wait for ring room. Bins that commit after that
cycle but before the kill reaches the peak unit count as committed, and
word 1 of the record names the first bin that did not commit. If this
includes the last bin, the job ends OK. An abort and a timeout in the
same cycle give ABORTED, and an abort after a timeout has been taken
leaves TIMEOUT. The ended job's tag is broadcast to every unit, which
drops its work at frame granularity, so the other contexts' records do
not change. In the offload build reads of the ended job's snapshot can
still be issued after its record, and their data and errors are
discarded. No bound on how late such a read can come is given, so software
must not assume that a snapshot buffer is free once the record is read.

.. table:: Submission status

   ===== ============== =================================================
   Code  Name           Cause
   ===== ============== =================================================
   0     ACCEPTED
   1     QUEUE_FULL     Four entries are allocated
   2     BAD_MODE       Mode above 4
   3     BAD_K          K or B outside the mode's range (section 3.1), or
                        ``N_p`` not a multiple of ``N_d`` in dual mode
   4     BAD_WINDOW     log2 W outside 6 to the build's maximum, except in
                        the full-code-space mode
   5     BAD_CODES      A named code set has a secondary length of 0 or
                        above 100
   6     BAD_SOURCE     The snapshot is too short, or a receiver slot is
                        not valid or not owned by the context, or the
                        source names no slot
   7     BAD_BINS       Zero bins
   8     BAD_RATE       A rate word outside ``[2^30, 2^31)``
   9     BAD_PARTITION  A named code set, a named slot (receiver build) or
                        a snapshot byte (offload build) lies outside the
                        context's partition
   ===== ============== =================================================

Checks are made in the order of the table, and the first failing one is
reported. A refused submission completes with PSLVERR, SUBMIT_STATUS bits
3:0 take its code and bits 15:8 keep the number of the last accepted job.

2.7 Interrupts
--------------

Each context has one level interrupt, ``irq[c]``, which is high while
IRQ_STATUS bit ``c``, IRQ_ENABLE bit ``c`` and CONTROL bit 8 are all set.
The output is registered and follows the status and enable bits one cycle
later. IRQ_STATUS bit ``c`` is set by nothing but the end of a ring write
of context ``c``, whether the record was written or the write failed, and
is cleared by writing 1 to it. A set and a clear in the same cycle leave
the bit set. A write to IRQ_STATUS, IRQ_ENABLE or bit 8 of CONTROL changes
the register at the end of the cycle after its setup phase, so a clear
whose setup phase is no later than the cycle in which the ring write ends
(section 2.2) leaves the bit set. Software that reads RING_HEAD and
RING_ERROR after clearing the bit misses no record.

3. Descriptor
=============

A job descriptor is 16 words. Words 12 to 15 are reserved and ignored.

.. table:: Descriptor words

   ====== ====================================================================
   Word   Fields
   ====== ====================================================================
   0      [2:0] mode, [3] channel, [8:4] K, [12:9] log2 W, [23:16] bin count,
          [28:24] blocks B (full code space), [29] both channels (full code
          space)
   1      [3:0] data code set, [7:4] pilot code set, [11:8] noise code set,
          [13:12] source (0 slot 0, 1 slot 1, 2 joined, 3 no slot; receiver
          build)
   2      [13:0] window start w0, taken modulo N_P
   3      Carrier word f0
   4      Carrier step df
   5      Rate word r0
   6      Rate step dr
   7      [19:0] first input sample
   8      [19:0] snapshot length in samples (offload build)
   9      [15:0] threshold factor T, 4 fractional bits
   10     Snapshot base address [31:0] (offload build)
   11     [7:0] snapshot base address [39:32]
   ====== ====================================================================

3.1 Modes
---------

The mode field selects the combiner mode of the datapath specification.
The limits of each mode, the channel it uses and the code sets it names
are listed below. ``N_d`` and ``N_p`` are the secondary lengths of the
data and pilot code sets, and a set is named when the mode uses it.

.. table:: Modes

   ===== ============ ===================================== ============== ======================
   Code  Mode         Limits                                Channel        Named code sets
   ===== ============ ===================================== ============== ======================
   0     Dual         ``1 <= K <= min(N_d, 10)``, ``N_p``   Both           Data, pilot, noise
                      a multiple of ``N_d``
   1     Pilot        ``1 <= K <= 20``                      Pilot          Pilot, noise
   2     Data         ``1 <= K <= min(N_d, 20)``            Data           Data, noise
   3     Exhaustive   ``1 <= K <= 10``                      Channel bit    That channel's, noise
   4     Full code    ``K = 1`` with ``1 <= B <= 20``, or   Channel bit,   The channels', noise
         space        ``K = 2`` with an even ``B`` up to    or both with
                      20. Both channels only with ``K = 1`` ``K = 1``
   ===== ============ ===================================== ============== ======================

The channel bit is 0 for the data channel and 1 for the pilot channel.
Fields that a mode does not use are ignored. A job's block count is ``K``,
or ``B`` in the full-code-space mode, and the snapshot check below uses it
in place of ``K``.

In the receiver build the snapshot length is ``SLOT_SAMPLES`` for one slot
and twice that for a joined snapshot. A snapshot is long enough when::

    start >= 1
    start + ((((K + 1) N_P - 1) r_max) >> 30) + 2 < length

with ``r_max`` the larger of the rate words of the first and last bins.
With a bin count of 0 the last bin's rate word is taken as ``r0``, so
``r_max`` is ``r0``. The first check of the BAD_RATE line uses the same two
rate words.

4. Record
=========

Every job produces one record of 32 words, in submission order for its
context.

.. table:: Record words

   ======== ==================================================================
   Word     Fields
   ======== ==================================================================
   0        [1:0] context, [15:8] job number, [19:16] status, [23:20] peak
            count, [31:24] retries
   1        [7:0] bins committed, [15:8] failing bin, 0 in an OK record
   2        Noise mean (float word)
   3        Threshold (float word)
   4        Phases above threshold
   5        Hypotheses
   6        Accesses
   7        Zero
   8 + 3p   Peak p statistic (float word), strongest first
   9 + 3p   [13:0] peak p code phase, [23:16] peak p bin
   10 + 3p  Peak p combination word
   ======== ==================================================================

The record status takes the values below. Peaks beyond the peak count
are zero, and words 2 and 3 are zero when the job ended before its noise
result committed.

.. table:: Record status

   ===== ========== ======================================================
   Code  Name       Meaning
   ===== ========== ======================================================
   0     OK         Every bin committed
   1     ABORTED    Software aborted the job while it ran. Bins below the
                    failing bin are committed and reported, and word 1
                    names the first bin that did not commit
   2     TIMEOUT    The job ran longer than its context's timeout, and is
                    reported as for ABORTED
   3     AXI_ERROR  A read of the snapshot failed. Bins below the failing
                    bin are committed and reported, and word 1 names the
                    failing bin. A failure in the noise pass ends the job
                    with no bin committed.
   4     FLUSHED    The job was still queued when software aborted the
                    context. Words 1 to 31 are zero
   ===== ========== ======================================================


5. Resets
=========

Each reset may be asserted alone at any time. The core reset returns every
register, queue and unit of the core domain to its reset state, except
DROPPED (section 2.3), and drops
any job in progress without a record, including a parked record and one
whose ring write has started. From the first core clock edge of the reset
until it ends, PREADY, RREADY and BREADY stay low and no AXI request is
issued. An APB access in progress when the reset begins is dropped without
PREADY and must be started again. The first APB access after the reset may
begin in the cycle after the reset ends and is served normally. The rings
are empty after the reset, because RING_HEAD and RING_TAIL are 0, while the
receiver build's ring entries keep their old contents.

For 4,096 core cycles after the core reset ends, the offload build issues
no read and no ring write, and it accepts and discards every read beat and
write response, because transfers issued before the reset may still
complete. The system must therefore return every read and every write
response within 4,096 core cycles of its request. A core reset in the
middle of a ring write can leave a burst whose address was taken with
fewer than 8 data beats, so the write channels of the interconnect must be
reset together with the core. In the receiver build the front end drops
its samples while the core is in reset and counts them in DROPPED.

The front-end reset clears the front-end sample count and aborts a capture
in progress, which leaves its slots that are not yet valid free and clears
the joined bit. Each reset is carried into the other domain by a request
and acknowledge handshake, and the sample FIFO stays empty until both
sides acknowledge. While the handshake is
incomplete, the linked bit of SLOT_STATUS reads 0 and a capture is refused.
A capture is already refused in the core cycle in which the front-end
reset request arrives, one cycle before the linked bit falls, to avoid
accepting a capture that the handshake then aborts.
A capture request made after the linked bit reads 1 stores no sample from
before it. The front-end reset changes no register of the core domain
other than SLOT_STATUS, SLOT0_FIRST, SLOT1_FIRST and DROPPED.

The front-end reset also clears DROPPED. A DROPPED read returns the old
count until the reset request reaches the core, and 0 from the cycle in
which the linked bit falls until the cycle before it reads 1 again. From
then on it returns the samples dropped since the front-end reset ended,
including those seen on ``fe_valid`` before the link was up.

6. Concurrent requests
======================

Requests from software, the datapath and the memory system can meet on one
register, entry or resource in the same cycle. The outcome in each such
case is given below. Where the table says that the order is free, either
order can occur and software must accept both.

.. table:: Outcome of concurrent requests

   ============================ ================================================
   Requests                     Outcome
   ============================ ================================================
   Read and datapath update     A read of RING_HEAD, RING_ERROR, QUEUE, STATUS,
                                IRQ_STATUS or a counter returns the value in
                                the cycle before PREADY, and an update in a
                                later cycle is seen by the next read
   Ring read and ring write     In the receiver build an APB read of the ring
                                window takes the RAM port, and the record write
                                waits a cycle. Entries between RING_TAIL and
                                RING_HEAD never change
   RING_TAIL and ring write     Both take effect. A record is written only to
                                an entry that the ring has free, so no unread
                                record is overwritten. A record that finds no
                                free entry because the tail moved back after
                                its job ended is parked (section 2.5). Room
                                made by the tail write is seen from the next
                                cycle, and a record that arrives as the write
                                completes sees the new tail
   RING_BASE or RING_SIZE       The write applies from the next record whose
   and ring write               write starts, including one that arrives as
                                the write completes. A record that a smaller
                                size leaves with no free entry is parked
   Two contexts' records        Written one at a time, in the order in which
                                the datapath ends the jobs, a parked record
                                excepted. The order between contexts is free
   IRQ_STATUS clear and set     The bit stays set. A record's order against a
                                clear follows from the end of its ring write
                                (section 2.7)
   RING_ERROR clear and a       The new failure is latched as the first, with
   failed write                 its job number
   CONTROL clear and a count    The counter holds the new event alone. A
                                record's order against a clear follows from
                                the end of its ring write (section 2.2)
   SUBMIT and a full queue      QUEUE_FULL with PSLVERR, nothing is queued, and
                                the queue is unchanged
   SUBMIT after ABORT           The submission waits until the scheduler has
                                taken the abort, so the new job is queued
                                behind the flushed entries and is not flushed
   ABORT and job completion     A job whose last bin has committed before the
                                scheduler takes the abort keeps its own record
                                status, and the abort flushes the entries
                                behind it. With no job running and no entry
                                queued the abort does nothing
   ABORT and a job's begin      The job that QUEUE bit 4 shows running when the
                                scheduler takes the abort ends ABORTED, even
                                before its first slot (for example behind a
                                full ring), and the entries behind it end
                                FLUSHED. Because an ABORT write completes
                                before the abort is taken, the order of the
                                write and a job's begin in those cycles is free
   ABORT and a full ring        The ABORTED and FLUSHED records wait for ring
                                entries like any record, each one in queue
                                order, while the other contexts go on
   CAPTURE and a job            A capture into a slot that is not free, and a
                                release of a slot that an allocated entry
                                names, complete with PSLVERR, so a queued or
                                running job never sees its slot change
   CAPTURE and a capture in     The new capture completes with PSLVERR and
   progress                     changes nothing, whichever context wrote it,
                                and the capture in progress goes on
   Release and a capture in     A release of a valid slot leaves a capture
   progress                     into the other slot running. A release by
                                the capture's owner that names one of its
                                capturing slots ends it (section 2.3)
   CODE_DATA and a job          A write to a code set that an allocated entry
                                names completes with PSLVERR
   Setup write and slot         The order of a SETUP, TIMEOUT or partition
   decision                     write and a slot decision in the same cycle
                                is free
   Ring write and a held        A record that reaches the registers while its
   context                      context is held is written if its ring has
                                room, and parked otherwise
   ============================ ================================================
