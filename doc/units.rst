..
   ==========================================================================
   units.rst : unit behaviour and the contracts between units
   ==========================================================================

=================================
Springbok-ACQ Unit Specification
=================================

The main path is ingest, wipe, sequencer, FFT, sequencer, combiner, peak
unit and registers. The sequencer ``sbk_xmul`` owns the FFT's one input
and one output, so signal blocks, replica frames and spectrum products all
pass through it. The scheduler sends slot commands to the sequencer, and
bin outcomes come back from the peak unit. The arithmetic of every step is
in the datapath specification; this document gives the order of events and
the contracts between units.

1. Conventions
==============

Every stream uses valid and ready, and a transfer happens in a cycle with
both high. A source holds its payload stable while valid is high and ready
is low. Every stream carries the slot tag ``{ctx, job, bin, noise, seq}`` of
the work it belongs to.

RAMs are instances of ``sbk_ram_sp`` (single port) or ``sbk_ram_tp`` (one
read and one write port). Both return read data two cycles after the read
is issued, and their contents are undefined after reset. Synchronizers
are instances of ``sbk_sync``, and a clock gate must be an instance of
``sbk_clock_gate``. The gate latches ``en`` OR ``test_en`` while ``clk`` is
low and drives ``gclk`` as ``clk`` AND the latched value. This release
instantiates none.

2. Slots and Frames
===================

2.1 Slot commands
-----------------

A slot is one Doppler bin of one job, or the job's noise pass. The
scheduler issues a job's slots in order: the noise pass, then bins 0 to
``B - 1``, and slots of different jobs may alternate. The sequencer
accepts a bin of the job it is running once the running bin's forward
frames are issued, and any other command only when it holds no slot. It
reports ``busy`` while a slot issues frames and ``waiting`` while a second,
speculative slot waits behind it. The scheduler offers a bin of the running
job only while no slot waits, and any other command only while the
sequencer is not busy, so an offered command is taken at the next slot
boundary. Each command carries the bin's carrier word ``f0 + b df`` and
rate word ``r0 + b dr``, formed by one addition per bin.

The scheduler stamps every slot command with the context's next slot number
``seq`` (``SLOT_SEQ_W = 4`` bits, counting modulo 16), and the number stays
in the tag of every frame, bin header and result of the slot. A job start
carries the number of the job's first slot. At most ``SLOTS_IN_FLIGHT = 8``
slots of a job are stamped after its last bin outcome (the noise result or
a bin end), and a slot that would exceed this waits.

``new_job`` is set on a bin command unless the last command taken was a bin
of the same job that no kill has hit since. The sequencer then transforms
the job's replicas before that bin's first inverse frame, so a bin never
depends on the slots of other jobs that ran before it.

2.2 Frame order
---------------

A frame is ``N`` elements, ``N/4`` cycles. For a dual bin of ``K`` blocks
the sequencer issues::

    F0 F1 I0 F2 I1 ... F(K-1) I(K-2) I(K-1)

where ``Fk`` is the forward frame of block ``k`` and ``Ik`` is the pair of
inverse frames of block ``k``, data then pilot. A single-channel bin has
one inverse frame per block, on the channel of section 8.1 of the datapath
specification. When the next slot command belongs to the same
job, its ``F0`` and ``F1`` take the places of ``FK`` and ``F(K+1)``, that
is, they are interleaved before ``I(K-1)`` and after it. Two
signal-spectrum buffers suffice because ``F(k+2)`` overwrites the buffer
that ``Ik`` has finished reading.

A full-code-space bin has the same order with ``B`` blocks in place of
``K``. With both channels each ``Ik`` is a data and a pilot inverse frame,
as in dual mode, and otherwise it is one inverse frame on the channel that
the descriptor's channel bit names. This gives ``2B`` frames per bin on one
channel and ``3B`` with both.

The noise pass issues the noise-code frame, ``F0`` of bin 0 and one data
inverse frame against the noise spectrum. A bin command with ``new_job``
then issues the replica of each channel in use, each after the last
inverse frame that reads the half of the code-spectrum store that it
overwrites. Dual mode and the full-code-space mode with both channels
transform the data and the pilot replica, and every other mode transforms
the replica of its one channel. An inverse frame starts only when its
spectrum buffer is completely written.

2.3 FFT
-------

``sbk_fft`` transforms one frame after another with no gap. Its header
travels with the data, and the output header carries the output exponent.
The overflow flag is valid on the last beat of the frame. The pipeline
stalls as a whole when its output is not ready, and a frame already inside
drains to the output even when no further frame follows. A source that
pauses inside a frame holds the whole pipeline, earlier frames included,
because no bubble may enter a frame, so no source may wait on the FFT
output in the middle of a frame. The overflow flag is 0 on every beat but
the last.

3. Wipe and Ingest
==================

3.1 Block commands
------------------

The sequencer sends the wipe one block command per forward signal frame,
in frame order. Block 0 of a bin starts from the descriptor's first sample
and phase zero. While producing block ``k`` the wipe saves its resampler
position and NCO phase at output ``N_P``, and block ``k + 1`` starts from
that state. Block commands of the next bin may follow before the current
bin's last block has finished.

3.2 Snapshot reads
------------------

For each block the wipe requests the input samples ``floor(P(j)) - 1`` to
``floor(P(j)) + 2`` over the block's outputs, and the ingest returns them
in order, eight to a beat. In the offload build the ingest turns a request
into 256-byte aligned bursts, issues the next block's bursts as soon as its
request is known, keeps up to 16 bursts in flight and drops the bytes
outside the request. Landing space for every outstanding burst is reserved
before the burst is issued, so RREADY never falls. A burst tag FIFO maps
every beat to its request's tag. A beat with an error response marks the
beats of its request, and the error reaches the scheduler with that tag.

In the receiver build the ingest reads the named slot, or slot 0 then slot
1 for a joined snapshot, at eight samples a cycle.

Samples fill the low lanes of a beat, and only the first and last beats of
a request can be partial. Every accepted request ends with exactly one beat
marked last. A killed request can be ended early by a single zero sample
marked last, which the wipe discards.

3.3 Capture
-----------

Front-end samples cross into the core domain through an asynchronous FIFO
with Gray pointers. Both pointers are held at zero until the reset
handshake of both domains completes. The synchronizers into the front-end
domain are reset from a registered copy of ``fe_rst_n``, one front-end
cycle after the port. The capture writes eight samples to a
slot word. A slot belongs to the context that captured it until that
context releases it. The snapshot store is single-port, and a slot is never
read while it is capturing.

The front end counts the samples that it drops in Gray code, and the count
crosses into the core through three flops, one more than the link's reset
request. The front-end reset clears the count in one step that is not a
Gray step. To avoid decoding a mix of the old and new bits, the core copy
reads 0 in every cycle in which the linked bit is low after that reset, and
it follows the count again from the cycle in which the core links. A sample
taken across the clear reaches the decode only in that time, because it
crosses one stage behind the request. A core reset alone leaves the count.

One capture runs at a time. A capture command that arrives while another is
in progress is refused, whatever its context, and a capture is accepted only
while the link is open, which the ingest sees one cycle before the linked
bit falls. A release that names a capturing slot ends the capture, and
every slot of it that is not yet valid becomes free. The registers refuse a
capture into a slot outside the context's partition without passing it to
the ingest.

4. Sequencer
============

4.1 Code store and replicas
---------------------------

The code-chip store holds 16 code sets written over APB. A replica frame
reads four samples' chips a cycle with the chip index ``floor(i * 10230 /
N_P)``, which is a multiply by a constant. Only elements below ``N_P`` read
the store. The second half of the frame is zero, so every read stays within
the 160 rows of the named set.

4.2 Spectrum stores
-------------------

The code-spectrum store has a data half and a pilot half, each holding one
spectrum with its exponent and recorded maximum. The noise pass writes the
noise spectrum into the data half. Each signal-spectrum buffer holds one
forward frame with its exponent and maximum. Spectra are stored in FFT
output order and read in natural order for the inverse frame.

4.3 Window and planes
---------------------

Inverse outputs pass the window filter and are written to the combiner's
plane for the block and channel, in FFT output order. Only FFT lanes 0 and
2 can carry lags below ``N_P``, so there are two write ports. Lane 0 of
beat ``c`` carries lag ``bitrev(4c)``, which is below ``N_P / 2``, and lane 2
carries the same lag plus ``N_P / 2``. During the
noise pass every lag below ``N_P`` is written to plane 0 with its lag as
index and ``wr_final`` set, and the combiner sums it instead of storing it.
The noise pass sends a bin header too, with ``tag.noise`` set and the
inverse frame's exponent as plane 0's exponent.

A full-code-space bin keeps every lag below ``N_P`` (``w0 = 0`` and ``W =
N_P``), so each beat writes both ports, with the lag as window index.
``wr_final`` marks the bin's last inverse frame. The writes of every frame
carry the fields below, which only the full-code-space path of the
combiner uses.

.. table:: Frame fields of the plane writes

   ============= ====== =====================================================
   Signal        Width  Meaning
   ============= ====== =====================================================
   wr_exponent   7      Output exponent ``e`` of the inverse frame
   wr_block      5      Block number of the frame
   wr_first      1      First beat of the frame
   ============= ====== =====================================================

4.4 Interlock
-------------

Every plane exponent of a bin is known once its last inverse frame can
start, because each follows from recorded maxima and schedules. The
sequencer sends the bin header with the plane exponents then, before the
first write to the bin's final plane. A full-code-space bin sends its
header when its first inverse frame starts, because the combiner must know
the mode before block 0 arrives, and each frame's exponent then travels
with its writes. The combiner keeps two header sets,
and ``hdr_ready`` falls when both are in use. Within a job, the ``i``-th window write of a
bin, counted in FFT output order on any plane, waits until the combiner has
read ``i + 1`` phases of the previous bin, or ``read_all`` is high.
``read_count`` counts the phases read of the oldest open bin one at a time,
and returns to 0 in the cycle after that bin closes, when the next open bin
becomes the oldest. A bin opens when the combiner takes its header, and
``read_all`` falls in the next cycle. The noise pass never opens a bin. Between
two jobs the sequencer waits for ``read_all``. After the last write of a
bin the sequencer sends the bin end with the OR of the bin's overflow
flags, forced to 0 when the bin ran with the safe schedule.

A full-code-space bin restarts every running sum with block 0, so its
header is held like the first header of a job until ``read_all`` is high,
and ``read_all`` stays low from the cycle after the combiner takes the
header until the bin's results and bin end have left. The next bin's first
write therefore waits for the whole previous bin. Because results leave at
one a cycle, the last frame's writes are taken at half the FFT rate, and
this costs about ``N/4`` cycles per bin, one frame time against ``2B`` or
``3B`` frames.

4.5 Kill
--------

A kill pulse names a job and a first bin. Every unit drops the work of
that job with that bin or a later one that it holds at the pulse. With
``whole_job`` set the noise pass and every bin of the job are dropped. The
tag's noise bit is set only together with ``whole_job``. A frame
already in the FFT finishes under its killed flag and is discarded at the
output. A source cut short finishes its frame with zeros under the killed
flag, because frames are atomic. The feed drops a wipe frame that arrives
killed, and one that differs from its running live forward frame, which is
left over from a block command held on its port across the pulse. While the
running forward frame is killed it takes no wipe data, and a frame at the
port waits for the next one. Commands accepted after the pulse are
unaffected. A killed bin counts as read in both interlocks from the pulse
onward, and the combiner and peak unit drop its results. A bin header of
killed work that is still waiting at the pulse is withdrawn in the next
cycle, which is the one exception to the hold rule of section 1, and a
header that the combiner takes in the cycle of its own kill opens no bin.

A kill also names the slots that it cuts by number, from ``tag.seq`` to
``last_seq``, and the range is empty when ``last_seq`` is ``tag.seq - 1``.
The range ends at the last number stamped for the context, because the
engine issues nothing while its kill is pending. A context runs one job at
a time and issues its bins in order, so every kill cuts a suffix of the
slots issued so far, and the range holds exactly the issued work that the
kill names by job and bin. The causes of a kill and the slots that each one
cuts are listed below.

.. table:: Kill ranges

   ============================== =================== ========================
   Cause                          First bin           Slots cut
   ============================== =================== ========================
   Discard of bin ``b``           ``b + 1``           Discarded slot to last
   Discard of the noise pass      0                   Discarded slot to last
   Read error on bin ``b``        ``b``               Failing slot to last
   Command taken while the        Smallest bin of the Taken slot to last
   context's kills drain          kills
   Preempted bin ``b``            ``b``               None
   Abort, timeout or noise-pass   ``whole_job``       Every slot of the job
   read error
   ============================== =================== ========================

The peak unit keeps a map of the 16 slot numbers of each context and marks
the numbers that a kill of the running job cuts. It drops a result whose
number is marked, or is cut by a kill pulse in the same or the previous
cycle, because a pulse reaches the map two cycles later. Results of a
context reach the peak unit in issue order, so a result with number ``s``
shows that every older number has sent its last result, and the numbers
from the last result seen up to ``s`` are cleared. A kill marks no number
behind the last result seen, and a clear wins over a mark in the same
cycle. Every marked number therefore lies between the last result and the
newest slot. Since the scheduler stamps at most 8 numbers past the last
outcome, a number is cleared before it is stamped again, and a number never
wraps onto a slot that can still send a result. A job start clears the
context's map and counts as a result of the number before the job's first
slot.

A discard kills every later slot of the job, and the scheduler sends that
kill after every discard, with a range that starts at the discarded slot.
That slot has sent its last result, so the range is never empty. The peak
unit drops every result of the context from the discard until a kill that
cuts the discarded number arrives. A killed bin whose results reach the
peak unit before the discard's kill is therefore dropped, and so is one
whose results arrive after it.

A preempted bin has sent no result, so its kill cuts no number, and the
bin takes the same number when it runs again. It is the newest slot of its
context and live, because preemption waits until the context's kills have
drained. Any number of kills in any order leaves each result dropped
exactly when a kill has cut its slot or a discard has come before it. No
kill clears another, and no kill is sent only to change the peak unit's
state.

5. Combiner
===========

The combiner holds 20 planes of ``W_MAX`` words of 36 bits. It processes
phases in the order in which the bin's final plane was written. For each
phase it reads every plane in use in one access into an operand register
file, forms partial sums in accumulation lanes (stage 1), squares and
compares in squaring lanes (stage 2), and sends the phase result. The two
stages work on different phases at once. After the bin's last phase it
sends the bin end with the bin's hypothesis and access counts and the
overflow flag, and releases the bin's header set. For the noise pass it
sums ``|R|^2`` of the written lags and sends one noise result with the mean
and the overflow flag, and no bin end. Results of a killed bin that left
before the kill pulse may still reach the peak unit, which drops them.

5.1 Lanes
---------

The first stage has 64 accumulation lanes, each with three complex sums,
and takes two operands a cycle. A round is one pass over the blocks with
up to 64 alignments, one a lane. The second stage has 64 squaring lanes,
and each cycle it takes one pick of up to 64 hypotheses from the round's
bank. The modes use the lanes as listed below.

Each accumulation lane is a module (``sbk_comb_acc_lane``) that holds its
own word of the bank. In dual and data modes, lane ``i`` of pick ``t``
of the second stage reads bank lane ``(i + 16 t) mod 64``, and in the
other modes lane ``i``, so each module of the second stage chooses from
four bank lanes. The 16 alignment slots (``sbk_comb_slot``) form the data
sums ``D1 + D2`` and ``D1 - D2``, and the 64 trial lanes
(``sbk_comb_trial_lane``) form the pilot sum, the hypothesis, its square
and its statistic word. In dual and data modes, trial lane ``s + 16 p``
takes sign pair ``p`` of the alignment in slot ``s``, and in exhaustive
mode it takes table entry ``s`` of group ``p``, so slot ``s`` and trial
lanes ``s``, ``s + 16``, ``s + 32`` and ``s + 48`` read bank lanes ``s +
16 k`` alone. Each such set is one module (``sbk_comb_group``). The tree
of the largest statistic takes the lanes in hypothesis order, alignment
first in dual and data modes, so ties keep the lowest hypothesis index
in every mode. The table entries of exhaustive mode and the tree stay in
the stage module.

.. table:: Lane use per mode

   =========== ================================== ==========================
   Mode        First stage                        Pick
   =========== ================================== ==========================
   Dual        Pilot minority sum and data sums   16 alignments, four sign
               ``D1`` and ``D2`` of one alignment pairs each
   Pilot       Minority sums of the blocks below  64 alignments
               ``ceil(K/2)`` and of the others,
               with ``R_sum`` of each half
   Data        Data sums ``D1`` and ``D2`` of one 16 alignments, ``D1 + D2``
               alignment, with the blocks from    and ``D1 - D2``
               ``ceil(K/2)`` on in lanes 32 to 63
               when ``N_d <= 32``
   Exhaustive  Lanes 0 to 15 build table ``A`` of 64 sign patterns
               ``R_0`` to ``R_4``, lanes 16 to 31
               table ``B`` of ``R_5`` to ``R_9``
   =========== ================================== ==========================

The exhaustive mode runs Algorithm 1 of "Fast M-Sequence Transform and
Secondary Code Constraints for Composite GNSS Signal Acquisition" as two
partial transforms. Entry ``a`` of table ``A`` is ``R_0`` plus ``R_1`` to
``R_4`` with the signs of bits 0 to 3 of ``a``. Entry ``b`` of table ``B``
is ``R_5`` plus ``R_6`` to ``R_9`` with the signs of bits 0 to 3 of ``b``,
and blocks at or above ``K`` count as zero. The last butterfly stage runs
in the squaring lanes. Lane ``i`` of pick ``t`` evaluates ``h = 64 t + i``
as ``A[h mod 16] + B[floor(u / 2)]`` when ``u = floor(h / 16)`` is even,
and as ``A[h mod 16] - B[floor(u / 2) XOR m]`` when it is odd, with ``m =
2^(K-6) - 1`` for ``K >= 6``. The second form uses the symmetry of the
transform, because negating every sign of ``R_5`` to ``R_(K-1)`` negates
the partial sum. Both tables are built together in ``min(K, 5)`` cycles,
and a phase needs ``max(1, 2^(K-7))`` picks.

5.2 Phase rate
--------------

A phase takes the larger of its first-stage cycles and its picks. The
first stage needs ``K`` cycles a round, ``ceil(K/2)`` in pilot mode and
in data mode with ``N_d <= 32``, and ``min(K, 5)`` in exhaustive mode. The sequencer's
next bin writes its first plane two frames after the final plane of the
current bin began, so a mode that averages more than ``3 N / (4 W)``
cycles a phase (12 at ``W = 2,048``) holds the FFT through the interlock.
The hold is about ``W c - 3 N / 4`` cycles a bin at ``c`` cycles a phase.
The cycles per phase at each mode's largest ``K`` and ``W = 2,048`` were
measured by ``make test-comb_rate_s4`` (dual L5) and ``make
test-comb_mode_rate_s23`` (the others), and the hold follows from them.

.. table:: Cycles per phase

   =========== ===================== ===== ======= ====== ======= ==========
   Mode        Codes                 K     Rounds  Picks  Cycles  Hold a bin
   =========== ===================== ===== ======= ====== ======= ==========
   Dual        L5, 10 and 20 chips   10    1       2      10.00   0
   Dual        E5a, 20 and 100 chips 10    2       7      20.00   16,384
   Pilot       L5, 20 chips          20    1       1      10.00   0
   Pilot       E5a, 100 chips        20    2       2      20.00   16,384
   Data        E5a, 20 chips         20    1       2      10.00   0
   Data        L5, 10 chips          10    1       1      5.00    0
   Data        E5b, 4 chips          4     1       1      5.00    0
   Exhaustive  None                  10    1       8      8.00    0
   =========== ===================== ===== ======= ====== ======= ==========

A single-channel bin of ``K = 20`` spans 40 frames, 327,680 cycles, so the
pilot mode on E5a loses about 5 % of the FFT's rate. A dual E5a bin of
``K = 10`` spans 20 frames and loses about 10 %. The data figures of L5
and E5b are bound by the arrival of the final plane's writes, not by the
lanes.

5.3 Full code space
-------------------

A full-code-space bin takes the header, every plane write and the bin end
while it is open, and uses the planes as banks of running sums and of
pending first blocks of ``K = 2`` pairs. Lag ``n`` lies in the plane below
at address ``n mod (N_P / 8)``, which is ``W_MAX`` words at both sizes.

.. table:: Full-code-space banks

   ========== ====================== ========================================
   Planes     Content                Plane of lag ``n``
   ========== ====================== ========================================
   0 to 7     Mantissas ``M[n]``     ``floor(8 n / N_P)``
   8 to 15    Pending block ``2m``   ``8 + floor(8 n / N_P)``
   16 to 19   Unused
   ========== ====================== ========================================

Each lag is a read-modify-write with the lazy rescale of section 13.3 of
the datapath specification. The two lags of a beat lie in planes ``q`` and
``q + 4``, and ``q`` steps through all four values on consecutive beats.
The write-back follows the read by 18 cycles, so an unbroken stream never
reads a plane that is being written, and a read that would meet a
write-back is held for one cycle. The last frame turns each new sum into
its statistic and sends the phase results in FFT output order at one a
cycle, once the windowed modes have no result left to send, and then the
bin end with the counts of section 13.4.

6. Peak Unit
============

The peak unit receives a job start with its threshold factor before the
job's first result. It turns the noise mean into the threshold, keeps the
staged peak list and count of section 11 of the datapath specification,
and reports each bin end and noise result to the scheduler as committed or
discarded. When the scheduler ends the job, the peak unit writes the
record.

7. Scheduler
============

Each context has a queue of four descriptors. An entry is allocated at
submission and freed when its record has been accepted by the registers.
A job engine per context holds the descriptor of the context's running job,
its next slot, its committed bins and its timeout, so the slots of up to
four jobs alternate under the rules of the interface specification. One
job begins at a time: its descriptor is read from the queue and the peak
unit receives the job start. Bins commit in index order within a job. On
a discard the engine kills the job's later bins, even when none has been
issued, issues the discarded slot again with the safe schedule, and then
the later bins. A command of the context that was offered before the kill
and taken after it is killed again. After the last bin commits the engine
ends the job.

The turn of deficit round robin stays with a context whose next slot is
late only because its last bins are committing, its ended job waits for
the end port or its next job is being read from the queue. While it waits,
a context of weight 1 may take its next turn early under the rules of the
interface specification, and the turn passes over that context once. A
one-bit flag per context records the early turn, and at most one is set.
Only a whole turn moves, because a slot that enters the sequencer after
another context's slot waits for the sequencer to empty, which costs the
FFT about as many cycles as the wait it fills. A slot taken early always
enters an empty sequencer. A holder that drains its later bins after a
discard also waits, so an early turn can fall in the middle of its job,
and its rerun then transforms its replicas again. A new turn sets the credits to the weight,
whatever was left from an earlier turn. While a priority job is ready the
slot choice offers only priority work, and a speculative bin of another
context that the sequencer holds, or takes later, is killed at once and
gives back its credit. This includes a bin of another priority context,
which has no credits to give back. Priority contexts take turns from a
pointer to the last one served, and a priority job that has begun but
has no slot yet goes ahead of that turn. A 4 x 4 bit matrix records which
such job began first, and the oldest one is registered a cycle ahead of
the slot choice. A priority context with work but no slot ready,
because its job is being begun, waits behind its last job's commits and
end, or drains after a discard, holds the slot choice the same way, so
the sequencer waits empty rather than start another context's slot. At
the priority context's own job boundary this leaves the FFT idle while
the last bin commits and the next job begins. Priority slots leave the turn where it was, and
the bin runs again with the context's next slot.

The hold costs throughput in two cases. The ring room of a context does
not count the record of its ending job until that record's ring write
starts, so the hold can idle the FFT for a priority job that then finds
no ring room and gets no slot. The kill of a speculative bin is decided
from the hold a cycle late, so for one cycle after a hold ends a
speculative bin can still be killed, and it runs again later. After an
abort followed by a new submission the hold lasts while the flushed
entries pass the end port one at a time. While one priority context holds
the boundary, every speculative bin of another priority context is killed,
so that context's bins each wait for an empty sequencer until the hold
ends. Records do not change in any of these cases.

A read error on a bin is taken at once, also while the rerun of a
discarded bin has not yet committed, because the error's kill cuts only
slots issued after the rerun. An abort or timeout stops the engine's issue
and requests a whole-job kill in the cycle in which it is taken. The
engine keeps counting commits until the kill has been granted and no
later outcome can arrive, and then requests the job end with the first
bin not committed as the failing bin, or OK if every bin committed.

The job ends of all contexts and the flushed entries share the one end
port of the peak unit, and a context has at most one record in flight.
An end can wait in that port while the peak unit writes another record,
and the peak unit builds the record from the context's state when it takes
the end, so a context's next job begins only after the peak unit has taken
its previous job's end.

8. Registers
============

The registers decode APB, hold the descriptor staging words and the
context setup, pass submissions to the scheduler and wait for its answer,
write code words to the sequencer, pass capture commands to the ingest,
and write every record into its context's result ring. ``sbk_regs`` holds
the register file and the ring state, ``sbk_regs_counters`` the
per-context counters, ``sbk_regs_park`` the record parked for each
context while its ring is full, ``sbk_regs_ring_rx`` the on-chip rings of
the receiver build and ``sbk_regs_ring_ax`` the AXI4 ring writer of the
offload build.

An access is decoded from the APB inputs in the first cycle of its
access phase, and the decode is registered. Reads and context-block writes
take effect in the next cycle from the registered decode, so the read
multiplexer and the write enables start from registers, and the read data
is registered onto PRDATA. Global writes change their registers at the end
of the first cycle of the access phase, except that a CODE_DATA write is
offered to the sequencer from the next cycle until it is taken.

The context setup reaches the scheduler as ``sbk_ctx_cfg_t`` per context,
with a weight of 0 passed on as 1. An ABORT write sets a pending bit, and
pending aborts are offered to the scheduler one at a time, lowest context
first, with ``abort_valid`` held until ``abort_ready``. A submission to a
context with an abort pending is held back until the abort is taken.
``ring_room`` is registered and is high when the context's ring would
still have a free entry after the record being written and the parked
record, if any, and no ring error is latched. It does not count a record
that is still on its way
from the peak unit, so the scheduler must count a job that it has ended as
holding an entry until ``done_valid`` names its context. ``held`` is the latched ring error. ``slot_valid``
pulses count SLOT_COUNT.

A record on the record interface starts a ring write when no other write
is in flight and its ring is not full. A record whose ring is full, because
software took the room back after the job ended, is copied into its
context's park register and ``ready`` is raised at once, so the record
port that every context shares never stalls on one ring. A parked record
is written ahead of the port once its ring has room, lowest context first,
and ``ring_room`` counts it as holding an entry. No write starts and no
record is parked in the cycle in which a ring register write completes, so
the decision sees the new tail, size and base. Otherwise the registers
raise ``ready`` only
when the entry has been written or its write has failed, so the peak unit
holds the record until then and the scheduler frees the queue entry after
the ring write. The ring writer of the receiver build stages one word a
cycle into the ring RAM (``sbk_ram_sp``, 4 contexts by 8 entries by 32
words), and an APB read of the ring window takes the RAM port for one
cycle, during which the staged word waits. The writer of the offload build
computes the entry address, then drives the address and the first data
beat together and advances each channel on its own handshake, and waits
for the write response. It issues no write for 4,096 cycles after reset
and drops any response meanwhile.

Either writer raises ``ring_done`` in the cycle after the ring write ends,
as section 2.2 of the interface specification defines the end, and
RING_HEAD, RING_ERROR and the interrupt status bit change at the end of
that cycle. The counters add a record's 32-bit sums over two cycles while
its ring write is in flight, low halves first, and the four record
counters commit the record two cycles after ``ring_done``. A CONTROL clear
takes effect two cycles after the setup phase of its write, so a clear set
up no later than the cycle after the end takes effect no later than the
commit and leaves the record's fields alone. The next ring write starts no
earlier than the commit cycle, so its sums are taken from the committed
counters.
