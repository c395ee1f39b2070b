..
   ==========================================================================
   design_review.rst : review findings on the architecture
   ==========================================================================

=============================
Springbok-ACQ Design Review
=============================

The architecture was reviewed before design work by reviewers who took no
part in it and were given only the requirements and the plan. Each finding
below was shown with a concrete failing case, and the architecture was
changed before any RTL was written. A covering test is named as its
``make test-NAME`` target. A finding that has no test yet is marked "not yet
covered" with what is missing, and its row is updated when the covering test
lands.

1. Severity
===========

The severity of a finding is graded as follows.

.. table:: Severity grades

   ======== ==================================================================
   Grade    Meaning
   ======== ==================================================================
   High     Wrong records, a hang or a missed acceptance target
   Medium   Wrong results in a narrower case, or a budget that cannot be met
   Low      A rule that the specification leaves unstated, with no wrong result
   ======== ==================================================================

2. Findings on the Plan
=======================

The first review covered ordinary operation, limits, errors, mode changes
and the budgets. Its findings and their fixes are listed below.

.. list-table:: Findings of the first review
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-1
     - A dual job transforms both replicas first, and the noise pass then
       overwrites one half of the code-spectrum store with the noise code,
       so every bin correlates one channel against the noise code.
     - High
     - The noise pass runs before the replicas are transformed.
     - ``top_ax_dual_short``, ``top_rx_dual_short``
   * - DR-2
     - With the minority sum added instead of subtracted, L5 pilot
       alignment 8 at K = 10 yields 6A instead of 10A, with the noise weight
       raised from 10 to 42 (a loss of 10.7 dB).
     - High
     - Y_p is formed as R_sum minus twice the window's minority sum, and the
       reported combination is corrected for its sign.
     - ``comb_layout_s1``, ``comb_full_s3``, which plant every alignment
       of the L5 pilot code, of three random 100-chip pilot codes and of
       dual L5
   * - DR-3
     - In full code space, block 0 is summed before the exponent of block 19
       is known, and 20 values of \|R\|^2 need 40 bits in a 36-bit plane word.
     - Medium
     - Sums are floats with a running exponent per bin and a specified
       rounding.
     - ``comb_full_space_layout_s41`` and ``comb_full_space_full_s43`` sum
       20 blocks with a strong block late in the bin against a reference of
       the running sums, and ``top_ax_full_space_long`` checks 20-block
       jobs bit for bit against the model.
   * - DR-4
     - The combiner is still reading bin b when the first inverse frame of
       bin b+1 fixes its plane exponent, so the remaining phases of bin b
       are aligned with the wrong shift.
     - Medium
     - Plane exponents and shifts are kept in two per-bin sets, and a set
       is released when the bin's last phase is read.
     - ``top_ax_exponent_change``, ``comb_layout_s1``
   * - DR-5
     - Cold start on one channel at 38 dB-Hz with K = 1 over 20 blocks
       detects only 87 to 90 percent of trials against the 95 percent
       target.
     - High
     - Full-code-space K = 1 can sum both channels non-coherently.
     - ``top_ax_full_space_long`` and ``top_rx_full_space_joined`` run K = 1
       on both channels over 20 blocks, ``top_ax_cold_start_short`` runs
       trials at the layout size, and ``top_ax_cold_start_engine`` and
       ``top_ax_cold_start_model`` run the trials in ``make acceptance``.
   * - DR-6
     - The noise pass measures the mean of \|R\|^2, which is twice
       sigma_n^2, so a threshold taken from the lead paper unchanged gives a
       false-alarm rate 2,400 times too low, and a 64-phase mean spreads the
       rate by a factor of three.
     - High
     - The threshold is T times the mean, and the mean is taken over all
       N_P lags.
     - ``top_ax_false_alarm`` measures the per-phase rate at K = 6 on
       the engine, and ``top_ax_false_alarm_full`` and
       ``stats_false_alarm`` at full size in ``make acceptance``. Every
       record checks the noise mean and threshold bit for bit.
   * - DR-7
     - A job of context B is admitted on slot 1 while an earlier joined
       capture of context A overwrites slot 1, and B's later bins run on
       A's samples without an error.
     - High
     - Slots carry a state and an owning context. A descriptor can name only
       a valid slot of its own context, and a capture into a slot that is
       not free is refused.
     - ``top_rx_submit_refusals``, ``top_rx_rewrite_while_queued``,
       ``top_rx_slot_race``
   * - DR-8
     - A short core reset leaves the front-end write pointer at 6, so a
       capture that starts right after it stores stale samples, and a
       front-end reset moves a gray pointer by two bits.
     - High
     - Resets cross by request and acknowledge, both pointers are held at
       zero until both sides acknowledge, resets have a minimum length, and
       captures are refused until the crossing completes.
     - ``top_rx_reset_capture``
   * - DR-9
     - A job is aborted after the combiner has read part of its last plane,
       and the next job's sequencer waits for phases that will never be
       read, so the engine hangs.
     - High
     - A kill marks the victim bin as read in both interlocks.
     - Kills by a read error or a retry: ``top_ax_axi_error``,
       ``top_ax_retry_order``, ``comb_layout_s1``. Kills by an abort within
       two frames of a bin header reaching the combiner:
       ``top_ax_abort_combiner``.
   * - DR-10
     - An AXI error on a speculative burst of bin b+1 ends the job before or
       after bin b commits depending on latency. A full ring holds one
       record while an abort of three queued jobs needs four.
     - Medium
     - Bursts carry their bin, earlier bins commit, the record names the
       failing bin, errors on killed work are ignored, and queue entries
       stay allocated until their record is written.
     - AXI error: ``top_ax_axi_error``, ``top_ax_axi_error_busy``. Abort
       with a full ring: ``top_ax_flush_full_ring``,
       ``top_rx_flush_full_ring``.
   * - DR-11
     - A full use-case-1 job takes about 5 M cycles and a cold-start trial
       about 10 M, which cannot run in the per-landing test time.
     - Medium
     - The test target runs short jobs and a short bin-time measurement.
       Full jobs and statistics run in a separate acceptance target.
     - ``make test`` and ``make acceptance``, whose run times are given
       in the README. The cold-start trials run as
       ``top_ax_cold_start_short`` in the test target and as
       ``top_ax_cold_start_engine`` and ``top_ax_cold_start_model`` in the
       acceptance target.

3. Findings on the Revised Plan
===============================

Four further cases were found by reading the revised plan. They are listed
below with their fixes.

.. list-table:: Findings on the revised plan
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R2-1
     - A snapshot slot is released and captured again, or a code set is
       rewritten, while a queued job still names it, so the job runs on
       other data than it was submitted with.
     - High
     - A release or code write is refused with PSLVERR while an allocated
       queue entry names the slot or the set.
     - ``top_ax_rewrite_while_queued``, ``top_rx_rewrite_while_queued``
   * - R2-2
     - A bin that overflows is run again with the safe schedule, but which
       later bins commit before the retry, and with which replica spectra,
       depends on the other contexts' traffic, so a record differs from a
       solo run.
     - High
     - Replicas always use the safe schedule, and a discarded bin runs
       again before any later bin of its job commits, so bins commit in
       index order.
     - ``top_ax_retry_order``, ``top_ax_exponent_change``
   * - R2-3
     - A result-ring write fails on the AXI port and the failure cannot be
       reported in a record.
     - Medium
     - The engine latches the first failed job number in RING_ERROR, frees
       the queue entry, raises the context's interrupt and serves the
       context no slot until software clears the error.
     - ``top_ax_ring_error``, ``top_ax_regs_ring_error``
   * - R2-4
     - Reads outstanding at a core reset return after it and are taken as
       samples of the next job.
     - High
     - After a core reset the AXI master issues no read and discards every
       read beat for 4,096 cycles. The system must keep read latency below
       that bound.
     - ``top_ax_reset_outstanding``

4. Findings on the Scheduling, Ring and Full-Code-Space Specification
=====================================================================

The specification of the scheduler's job engines, the result rings and the
full-code-space mode was reviewed by a reviewer who read only the
requirements and the specification. The findings are listed below with the
state of the RTL that each case exposed.

.. list-table:: Findings on the scheduling, ring and full-code-space specification
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R3-1
     - A bin overflows while the next bin runs, the next bin is killed and
       later runs again under the same tag, and a peak-unit filter that
       never expires drops its results, so the job hangs. The same holds
       for a noise-pass retry, for a job number reused 256 jobs after an
       abort, and for a discard kill between a priority kill and the kill
       that clears the filter.
     - High
     - The RTL already cleared the filter at the first result of a re-run
       and at a job start. A kill wanted before the clearing kill has gone
       out now takes its place. The specification states the three ways
       the filter is cleared.
     - ``top_ax_retry_reissue``, ``top_ax_retry_tag_reuse``,
       ``top_ax_retry_priority_race``
   * - R3-2
     - Credits kept by a context that is skipped behind a full ring add to
       its next turn, so a 64-slot window holds 36, 14, 7 and 7 slots at
       4:2:1:1.
     - High
     - A turn grants exactly the weight, and credits left when the turn
       moves on are dropped.
     - ``top_ax_share_hold``, ``top_ax_share``, ``top_ax_sched_shares``
   * - R3-3
     - Software moves RING_TAIL back or shrinks RING_SIZE between a job's
       end and its ring write, the write is refused, and the record held
       on the shared record port stops every other context.
     - High
     - A record without a free entry is parked per context and written as
       soon as its ring has room. The shared port never waits.
     - ``top_ax_ring_tail_rewrite``, ``top_rx_ring_tail_rewrite``
   * - R3-4
     - A CONTROL counter clear in the cycles where a ring write's counts
       are staged is lost, and the counters take the staged sums.
     - Medium
     - A clear up to the commit leaves the record's fields alone, and the
       counts commit two cycles after the write ends.
     - ``top_ax_counter_clear``, ``top_rx_counter_clear``
   * - R3-5
     - A job whose bins all committed waits behind a full ring past its
       timeout and would end TIMEOUT, and the order of an abort and a
       timeout taken together is not defined.
     - Medium
     - A job with every bin committed ends OK, commits made while an abort
       or timeout is taken still count, and an abort and a timeout in one
       cycle give ABORTED.
     - ``top_ax_timeout_cases``
   * - R3-6
     - Words 2 and 3 of a record are not defined for a job that ended
       before its noise result committed.
     - Medium
     - Both words are zero in that case.
     - ``top_ax_noise_pass_end``, ``top_rx_noise_pass_end``
   * - R3-7
     - A priority job becomes ready after another context's next bin has
       been offered but before the sequencer takes it, and waits two slots.
     - High
     - The RTL already offered only priority work while a priority job is
       ready and killed a held speculative bin as a level condition. The
       specification now says so.
     - ``top_ax_priority_offsets``

The reviewer also checked and found sound the exact 4:2:1:1 cycle with
every context ready, the slot bound of a priority start during a held
speculative bin, abort with a full ring, the timeout bound, the 16-bit ring
counters, RING_ERROR reporting each job once, a core reset in a ring write,
the bank layout and write-back spacing of the full-code-space sums, their
36-bit bound over 40 terms, and the cost of a full-code-space bin.

5. Findings on the Slot-Numbered Kill
=====================================

Kills were changed to name slots by number, and the peak unit's filter of
the last kill to a map of cut numbers per context. The change was worked
through the cases R4-1 to R4-6 by its designer and checked by the kill
filter proof. A reviewer who took no part in it then worked it through
from the requirements, the architecture and the change, and found R4-7
and R4-8.

.. list-table:: Findings on the slot-numbered kill
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R4-1
     - Results of bin ``b + 1`` reach the peak unit after bin ``b`` is
       discarded and before the discard's kill, so the last result seen
       moves past the discarded number. The kill then marks that number,
       no later result clears it, and the slot that takes the number 16
       slots later loses every result, so the job hangs.
     - High
     - A kill marks no number behind the last result seen, and a clear
       wins over a mark in the same cycle.
     - ``formal_peak_filter_prove``, ``peak_s1``, ``peak_s2`` (jobs of up
       to 40 bins)
   * - R4-2
     - A bin end of a killed bin reaches the peak unit in the few cycles
       between the discard before it and the discard's kill, and its peaks
       are committed. This rested on a bin lasting longer than those
       cycles.
     - High
     - The peak unit drops every result of the context from a discard
       until a kill that cuts the discarded number.
     - ``formal_peak_filter_prove``, ``peak_s1``, ``peak_s2``
   * - R4-3
     - A discard with no later bin issued sends no kill, so the peak unit
       would drop the rerun's results for good.
     - High
     - The engine sends a kill after every discard, with a range that
       starts at the discarded slot and is never empty.
     - ``peak_s1``, ``top_ax_overflow_retry``, ``top_ax_retry_order``
   * - R4-4
     - A slot cut by a kill is preempted and gives its number back, and
       the rerun takes the marked number.
     - High
     - None needed. A preemption waits until the context's kills have
       drained, and the sequencer has dropped a killed waiting slot by
       then, so a preempted slot is never cut.
     - ``sbk_sched_checker`` reuse assertion in every top-level test
   * - R4-5
     - A read error of a slot killed by a discard names the killed number,
       and its kill would cut the rerun of the discarded bin.
     - Medium
     - None needed. The ingest reports no error of a read killed at the
       pulse, and the engine takes no error on a bin at or above its issue
       pointer, which the discard has moved back.
     - ``top_ax_axi_error``, ``top_ax_isolation_axi_error`` (no directed
       case yet)
   * - R4-6
     - A context with 8 slots stamped past its last outcome waits for an
       outcome, and would wait for good if all of them were killed.
     - Medium
     - None needed. A discard's outcome leaves room for the rerun, a
       preempted slot gives its number back, and a read error or a stop
       ends the job, whose next start opens the window again.
     - ``sbk_sched_checker`` window assertion in every top-level test
   * - R4-7
     - Context 0's record is being written, so the peak unit does not take
       ends. Context 1's job ends, its engine goes idle as soon as the end
       is offered, and its next job begins. The peak unit clears context
       1's state for the new job, then takes the old end, writes the old
       job's record from the cleared state and stops the new job, whose
       results are then all dropped until its timeout. This fault is older
       than the slot numbers.
     - High
     - A context's next job begins only after the peak unit has taken the
       end of its previous job.
     - ``top_ax_end_behind_record``
   * - R4-8
     - The kill filter proof assumes that no slot is stamped in the first
       cycle of a discard's fence, while the scheduler, which sees the
       outcome one cycle later, can take a slot then. The filter handles
       that slot, because the kill's range covers it, but the proof does
       not reach the sequence. The four-context task, bounded at 12
       cycles, is too short for a discard and its kill to meet a number
       wrap.
     - Low
     - None needed in the filter. The slot model now stamps a number or
       gives the newest one back in the first cycle of a fence, and the
       four-context task is proved unbounded by k-induction at depth 8.
     - ``formal_peak_filter_prove``, ``formal_peak_filter_contexts``,
       ``formal_peak_filter_reach``, ``sbk_peak_checker`` kill rule in
       every top-level test

The cases also checked and found sound were two kills of a context that
meet in the engine, where the older first number wins and the bins and
whole-job flags merge as before, a priority kill at any offset after a
discard, which cuts no number and leaves the discard's fence in place, a
second discard while a rerun is in flight, an abort and a read error while
a rerun is in flight, wrapping of the slot number within a job of 255
bins, and a reset in mid-job. The bin-255 kill that cleared the filter,
the peak unit's rerun mark and the scheduler's rule that held a read error
until a rerun committed existed only for the old filter, and were removed.

6. Findings on the Early Turn
=============================

The slot choice was changed so that a context of weight 1 may take its
next turn early while the turn's holder waits at a job boundary. A
reviewer who took no part in the change worked it through from the
requirements, the architecture and the change, with a model of the slot
choice over every placement of the weights 4:2:1:1.

.. list-table:: Findings on the early turn
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R5-1
     - Weights 1:1:2:4 in context order. Context 3 holds the turn at a job
       boundary and context 0 takes an early turn. When the turn later
       wraps past context 0, the distance from the turn to context 0 is
       formed one bit too wide, so context 0 is never counted as passed,
       keeps its early flag and is skipped in every later round. It gets
       no slot and its jobs time out or hang.
     - High
     - The distance is cut to the width of a context number before the
       compare.
     - ``top_ax_share_rotated``
   * - R5-2
     - Weights 2:1:1:1. A 64-slot window that starts at a regular slot of
       context 2 and ends just after one of its early slots holds 14 of
       its slots against a share of 12.8.
     - Low
     - None. The one-slot bound is stated for 4:2:1:1, where a round
       moves one slot forward within itself and every window stays within
       one slot. The interface specification says so.
     - ``top_ax_share``, ``top_ax_share_rotated``
   * - R5-3
     - A holder that is draining after a discard also waits with credits,
       so a context of weight 1 can take an early turn in the middle of
       the holder's job, and the rerun then starts in an empty sequencer
       and transforms its replicas again.
     - Low
     - None. Shares are unchanged, and the cost is one replica transform.
       The unit specification states the case.
     - ``top_ax_retry_order`` (records only)

The reviewer also checked and found sound the index-order 4:2:1:1 case
with boundaries at every slot of a turn, an early slot entering only an
empty sequencer, so that a priority kill never hits it, a priority job
while an early turn is outstanding, the credits of the holder and of the
early context, an early context that is held, has a full ring, is aborted
or ends its job on the early slot, a holder that is aborted, times out,
has a read error or a full ring, weights 1:1:1:1, and reset.

7. Findings on the Priority Start
=================================

The top-level priority tests, run again under the coverage simulator's own
random stream, showed a case in which a priority job started two slots
after its submission. The slot choice was changed by its designer (R6-1).
A second review then worked cases through the changed slot choice and
found R6-2 to R6-9. R6-4 was then fixed in the slot choice. R6-2 leaves
the one-slot start of the requirements unmet, and its test is listed as a
known failure.

.. list-table:: Findings on the priority start
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R6-1
     - A priority context submits its next job while the last bin of its
       running job is in the sequencer. When that bin leaves, the new job
       cannot begin until the bin has committed and the job's end has
       passed to the registers, so it is not ready, and the slot goes to a
       backlogged context. The priority job then waits for that whole slot
       as well, two slots in all.
     - High
     - A priority context whose job is accepted but not ready, or whose
       running job has bins left, holds the slot boundary and the
       sequencer waits empty. A speculative bin of another context is
       killed while the boundary is held, as it is once the job is ready.
       The scheduler checker asserts that no other context is served
       while a priority job waits to begin or for its first slot.
     - ``top_ax_priority_queued``, ``top_ax_priority``,
       ``top_ax_priority_early_turn``
   * - R6-2
     - A priority job submitted while the last bin of its own context's
       running job is taken starts its first slot 8,418 to 8,426 cycles
       after submission, against 3,081-cycle bins. It begins only once
       the last bin has committed and the peak unit has taken the old
       job's end, and its noise pass then needs an empty sequencer.
       ``top_ax_priority_queued`` checks only that no other slot is kept.
     - High
     - Not fixed. In ``top_ax_priority_queued_start`` (seed 98) the last
       bin is taken at cycle T behind bin 0, bin 0's last frame starts and
       frees the sequencer's second entry at T + 3,139, the sequencer
       empties at T + 6,278, the bin commits at T + 8,408, the peak unit
       takes the end at T + 8,411 and the noise pass is taken at
       T + 8,419, against a 3,081-cycle slot. Since no entry is free
       before T + 3,139, the noise pass can start within one slot only if
       it takes the place of the last bin. See the rule below the table.
     - ``top_ax_priority_queued_start`` (known failing)
   * - R6-3
     - The terms ``!held`` and ``ring_room`` that keep a held or full
       priority context from holding the boundary had no test. Without
       the ``ring_room`` term a context beside a full priority ring got
       no slot, and every priority test still passed.
     - Medium
     - Tests, and the term is kept. A held priority context and a
       priority context with a full ring that is not read run beside
       contexts that must keep getting slots, with every record compared
       with the model. The ring-full test fails on a copy of the slot
       choice without the ``ring_room`` term, and both fail without both
       terms. The ``!held`` term is not a duplicate. The registers form
       the ring room from the ring error a cycle late, so in the first
       cycle of a hold the context still has room, and without the term
       it would hold the boundary for that cycle and could kill a
       speculative bin for nothing. The scheduler checker asserts that a
       held context has room in no other cycle, and that the boundary is
       held only while a priority context is neither held nor full. On a
       copy of the slot choice without the ``!held`` term alone,
       ``top_ax_priority_ring_error`` fails on the second assertion.
     - ``top_ax_priority_ring_error``, ``top_ax_priority_ring_full``
   * - R6-4
     - With two priority contexts, a job of the second one that arrives
       during a speculative bin of the first waits for that bin, because
       a priority context's speculative bin is never killed. It starts
       6,274 to 6,279 cycles after submission, against 3,081-cycle bins.
       This is older than R6-1.
     - Medium
     - A priority job kills the speculative bin of any other context,
       priority contexts included, and a priority job waiting for its
       first slot goes ahead of the turn among priority contexts, oldest
       start first. The job now starts 2,114 cycles after submission.
     - ``top_ax_priority_two``, ``top_ax_priority_three``
   * - R6-5
     - The hold can idle the FFT for a priority job that then gets no
       slot, because ring room does not count the ending job's record
       until its ring write starts. A speculative bin can be killed for
       nothing in the cycle after a hold ends.
     - Low
     - Throughput only, described in units section 7.
     - ``top_ax_priority_hold_idle`` prints the idle FFT cycles of the
       case (section 5.5 of the verification document)
   * - R6-6
     - After an abort and a new submission the hold lasts while the
       flushed records are written one at a time, which the
       specification did not say.
     - Low
     - Described in interface section 2.6 and units section 7.
     - None
   * - R6-7
     - The scheduler checker kept a submission done in the cycle of an
       abort as waiting to begin, while the scheduler flushes it, because
       its entry was allocated a cycle earlier.
     - Low
     - The checker clears the count of unbegun jobs on an abort.
     - The priority, share, scheduling, kill and ring tests of the
       offload build
   * - R6-8
     - The scheduler checker does not assert the hold for a running
       priority job with bins left, as while it drains after a discard.
     - Low
     - The checker follows each priority job from its start until its
       last bin is taken, and again from a discard, and asserts that only
       priority contexts are served meanwhile. An abort, a read error or
       a whole-job kill ends this, because the job can then end short of
       its last bin. Contexts with a timeout are left out, because the
       engine stops a timed-out job a cycle before the checker sees it.
     - ``top_ax_priority``, ``top_ax_kill_own_context``
   * - R6-9
     - Interface section 2.6 did not say that strict priority also covers
       the priority context's own job boundaries.
     - Low
     - The section states that the other contexts get no slot while the
       boundary is held and that their timeouts keep counting.
     - None


The fix of R6-4 changes only the slot choice and the condition of the
preemption kill. Among the priority contexts with a slot ready, a job
that has begun and has had no slot yet is served first, the one that
began first ahead of the others. Otherwise the turn moves on from the
last priority context served. A cycle after the choice, the speculative
bin in the sequencer is killed when a priority context other than the
bin's own has a slot ready or holds the boundary. The kill is the
preemption kill that a bin of any other context already receives. It
names the job and the bin, cuts no slot number because the bin has sent
no result, and the bin runs again under the same number when its context
is next served. The kill filter's proof and the job engine's proof do not
depend on the priority bit, so bins still commit in index order within a
job, the records of a context still leave in job order through the one
end port, and every accepted descriptor still ends with one record. Two
priority contexts with work alternate, and since a slot of another job
never enters behind a running slot, the sequencer empties at every such
boundary.

R6-2 needs a job of a context to start while that context's last job
still runs, which no part of the scheduler or the peak unit allows today.
The measured case rules out the simpler orders. A noise pass taken behind
the last bin, once a sequencer entry is free, comes 58 cycles late at
best, and one that waits for the last bin's commit comes 2.7 slots late.
The rule proposed is therefore that the new job's noise pass kills the
old job's last bin while it waits in the sequencer, as a priority job
kills any speculative bin, and takes its entry behind the running bin.
The old job's last bin then runs again after the noise pass, and the new
job's bins follow the old job's end. This needs four changes. The
sequencer takes a noise pass of another job into its second entry and
holds its noise-code frame until the running bin's last inverse frame
has read the data half of the code-spectrum store. The job engine keeps
the next job's descriptor and issues its noise pass before the old job's
rerun. The peak unit takes the new job's noise result into a second
record state (threshold factor, noise mean and threshold) while the old
job's list and counts go on in the first, and moves it into the first
when it takes the old job's end, so the old record is built from the old
job's state alone and leaves first. The kill filter and the peak unit
match kills and results of both jobs of the context, and an abort or a
timeout during the overlap ends the old job and flushes the new one. None
of this is built. The kill filter's proof, the engine's proof and the
scheduler checker would each need a second job per context.

8. Findings on the Priority Slot Change
=======================================

The slot choice was changed so that a priority job kills the speculative
bin of any other context, priority contexts included, and so that a
priority job that has begun and has had no slot yet is served ahead of the
turn among priority contexts, the earliest begun first (R6-4). A reviewer
who took no part in the change worked cases through the scheduler and its
checkers cycle by cycle and ran the top-level tests named below. R8-1
was fixed as proposed. The other fixes are proposals.

.. list-table:: Findings on the priority slot change
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R8-1
     - A begun priority job whose context has a full ring stays in
       ``unserved`` and stays the oldest, because the flag clears only on
       the job's first slot or when its engine is idle. ``unserved_first``
       then names a context that is not eligible, and a later begun
       priority job falls back to the turn. In the test, context 0's
       second job waits behind a full one-entry ring, contexts 2 and 3
       run backlogged priority jobs, and context 1's job 0 is submitted.
       At the next boundary the slot goes to context 3 (bin 2) with
       ``eligible`` = 1110, ``unserved`` = 0011 and ``unserved_first`` =
       0001, and context 1 starts 10,122 cycles after its submission,
       where slots of alternating priority contexts come about 5,190
       cycles apart. One round in four fails while the ring is full,
       because the case needs the turn to stand before the other running
       context, and no round fails once context 0's ring is read. By
       reasoning, a held context (ring write error) and a job aborted
       before its first slot whose end waits for ring room act the same
       way.
     - Medium
     - Fixed. An older job counts in ``unserved_oldest`` only while it
       can be served, ``unserved[d] && priority_ctx[d] && job_more[d] &&
       !contexts.held[d] && contexts.ring_room[d] &&
       unserved_older[d][c]``. ``job_more`` falls at an abort. A checker
       assertion that a load made while a begun, unserved priority job is
       eligible serves such a job is not written yet.
     - ``top_ax_priority_blocked_oldest``, which failed before the fix.
       Under the coverage simulator's random stream it still fails in
       one round (context 1's job starts 4,154 cycles after submission,
       one bin of another priority context kept), so the fix does not
       cover every case. That round is not analysed yet.
   * - R8-2
     - ``assert_priority_running`` clears a context's bins left when the
       sequencer takes its last bin. A priority context's last bin can
       now be killed as a speculative bin for another priority context,
       or killed again after it is taken while its engine drains, and it
       then runs again. Until the rerun is taken the assertion no longer
       requires the hold for that context, although the scheduler still
       holds. ``top_ax_priority_last_kill`` reaches the kill in every
       round, but all its contexts have priority, so the assertion could
       not fire there. A probe of ``top_ax_priority_three`` counted no
       such kill.
     - Low
     - Set bins left again on a kill of the context that is not a
       whole-job kill, unless the job is stopped.
     - None, found by reasoning
   * - R8-3
     - ``assert_hold_owner`` requires only that some priority context is
       neither held nor full. With a second priority context configured,
       even an idle one, the assertion cannot see a held or full context
       holding the boundary, so it catches the loss of the ``!held`` or
       ``ring_room`` term only when one priority context is configured.
     - Low
     - Require that such a context also has work, from the checker's own
       unbegun count, ``unserved`` flag or bins left.
     - None, found by reasoning
   * - R8-4
     - Two priority contexts with backlogged jobs alternate, and each slot
       enters an empty sequencer, so slots come about 5,190 cycles apart
       against 3,081 cycles for consecutive bins of one job. Units
       section 7 lists the throughput lost to the hold but not this case,
       which predates the change.
     - Low
     - State the cost in units section 7.
     - Trace of ``top_ax_priority_blocked_oldest``

The reviewer also worked through and found sound a priority job on each
context while another context's speculative bin is the last of its job,
which is killed, runs again and, for a normal context, gets its credit
back (``top_ax_priority_last_kill`` with priority contexts, 2,114 cycles
to each start, and 6,279 cycles on a copy of the scheduler that never
kills a priority context's bin), two and three priority jobs arriving
within one slot, a second submission during the first one's noise pass,
which goes ahead of the first job's bin 0 because no bin enters behind a
noise pass, a submission in the cycle of another priority context's kill,
which is ordered by its begin like any other and cannot kill the same bin
twice because of ``preempt_done``, an abort of a job that holds the
boundary or for which a bin was killed, which ends the hold in the next
cycle, a timeout, which applies only after a first slot, a full ring or
ring error of the killed or of the waiting context, the oldest-first flags
across an abort before the first slot (R8-1 apart), a core reset and a
flush, two jobs beginning in one cycle, which the one-at-a-time begin
rules out, and the credits and deficit round robin of the normal contexts,
which see the change only when a priority context is configured.
``assert_held_room`` follows the registers' one-cycle lag, and
``assert_no_issue_at_kill`` holds by construction, because the engine
stays draining until the cycle after its grant, so neither can fail on
legal behaviour. Whether their antecedents occur in the tests was not
counted. ``top_ax_share``, ``top_ax_share_rotated``,
``top_ax_share_hold``, ``top_ax_priority``, ``top_ax_priority_two``,
``top_ax_priority_three``, ``top_ax_priority_ring_error`` and
``top_ax_priority_last_kill`` passed before the fix of R8-1. With the
fix, ``top_ax_priority_blocked_oldest`` passes with no bin kept in any
round, and every other ``top_ax_priority*`` test but the two known
failures of R6-2, ``top_ax_sched_priority``, ``top_ax_sched_shares``,
``top_ax_share`` and ``top_ax_isolation_abort`` pass.

9. Findings on the Capture Rule
===============================

A proof of the receiver's snapshot slots showed that a release could free
another context's slot, and the capture rule was changed to refuse a
capture while another is in progress. A reviewer who took no part in that
change then reviewed it against the requirements and the architecture. The
original finding and the review's findings are listed below.

.. list-table:: Findings on the capture rule
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R7-1
     - Context A captures slot 0, and context B's capture of slot 1 is
       accepted while A's capture runs. A's release of slot 0 then ends
       the capture and frees B's slot 1 as well.
     - Medium
     - A capture write completes with PSLVERR while another capture is in
       progress, so every capturing slot belongs to the one capture in
       progress.
     - ``top_rx_capture_overlap``, ``formal_ingest_rx_owner``
   * - R7-2
     - A release of slot 1 of a joined capture while slot 0 fills frees
       both slots and ends the capture, while the specification said that
       a release frees the named slots. The slot assertion and the proof
       checked the owner of a freed slot, not that it was named.
     - Medium
     - The rule was kept and stated. A release that names a capturing slot
       ends the capture and frees every slot of it that is not yet valid,
       because a joined capture cannot go on with its second slot taken
       away. The assertion and the proof now require a freed slot to be
       named, or to be a capturing slot of the capture that the release
       ends, and check that such a release ends the capture.
     - ``top_rx_joined_capture``, ``formal_ingest_rx_owner``
   * - R7-3
     - No test had a context start a second capture while its own ran, and
       the assertion that compared the owners of capturing slots was
       silent when both had the same owner.
     - Medium
     - The ingest checker asserts that a capturing slot is the current
       slot of the capture in progress or its pending joined slot.
     - ``top_rx_capture_overlap``
   * - R7-4
     - No test had an owner release a valid slot while another context
       captured the other slot.
     - Medium
     - Test added. The capture goes on and its slot becomes valid.
     - ``top_rx_capture_overlap``
   * - R7-5
     - No test let a capture finish after a refusal and then used the slot
       of the refused context.
     - Medium
     - The test lets the first capture end, retries the refused capture to
       valid, checks SLOT1_FIRST and the owner, and runs a job on the slot
       whose record is compared with the model.
     - ``top_rx_capture_overlap``
   * - R7-6
     - The partition was checked at submission only, so a context without
       slots could capture and, under the new rule, block every other
       context's captures.
     - Medium
     - A capture write that names a slot outside the context's SLOT_PART
       completes with PSLVERR after 1 wait state. A release is not checked
       against the partition. The register checker asserts that no such
       capture reaches the ingest.
     - ``top_rx_capture_partition``
   * - R7-7
     - In the core cycle in which a front-end reset request arrived, the
       linked bit still read 1 and a capture was accepted, to be aborted
       in the next cycle.
     - Medium
     - A capture is accepted only while the link is open, one cycle before
       the linked bit falls. The proof and the ingest checker assert that
       no capture is accepted while the link is closing.
     - ``formal_ingest_rx_owner``
   * - R7-8
     - The joined bit stayed 1 after a front-end reset cut a joined
       capture, until the next capture.
     - Low
     - The joined bit is cleared whenever a capture is cut. The ingest
       checker asserts that the joined bit is set only while both slots
       are held by one context.
     - ``top_rx_joined_capture``
   * - R7-9
     - A CAPTURE write or a release that named no slot completed with
       PSLVERR, which the specification did not state.
     - Low
     - Stated in the capture registers.
     - ``top_rx_capture_partition``
   * - R7-10
     - The refusal of a capture during another was missing from the table
       of concurrent requests and from the unit contract, and nothing said
       how software finds the cause or how long a refusal lasts.
     - Low
     - Stated. PSLVERR carries no cause, software reads SLOT_STATUS, and a
       refusal lasts up to about 22 ms at full size.
     - None, the rule is covered by R7-1
   * - R7-11
     - R7-1 had no row here, and no simulation cover point showed a capture
       refused during another.
     - Low
     - This section, and the cover point
       ``cover_capture_refused_mid_capture``.
     - Coverage run of ``top_rx_capture_overlap``

10. Findings of Verification after Layout
=========================================

Random kill tests and a review of the specification against the design
after layout found the faults below. R9-1 to R9-3 and R9-7 were mended
in the RTL, R9-4 and R9-5 in the testbench, and R9-6 is listed among the
known issues of the README.

.. list-table:: Findings of verification after layout
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R9-1
     - Context A is aborted while its forward frame runs at the
       multiplier feed, and context B is aborted in the next APB transfer.
       The feed fills A's killed frame with zeros. Context C's job starts
       its noise pass, and its first wipe frame reaches the feed before
       the fill ends. The feed took that live frame for one left over from
       killed work, because it did not match the running frame, and
       dropped it whole. C's job then waited for good, and so did every
       later job.
     - High
     - A wipe frame that does not match the running frame is dropped only
       while that frame is live. While the running frame is killed, the
       frame at the port waits for a later feed frame, which takes it or,
       if it is left over, drops it. The multiplier checker asserts that
       no unmarked first wipe beat is consumed while the running frame is
       killed.
     - ``top_ax_abort_pair_full_rate``, ``top_ax_hang_random_s21``,
       ``_s1`` and ``_s27`` (hang before the fix),
       ``top_ax_hang_random_s26`` and ``top_ax_hang_random``
   * - R9-2
     - A replica frame read the code-chip store for its zero half too, so
       the row ran past the named set's 160 rows. Set 15 then addressed
       rows past the store, and every other set read the next set's rows
       for nothing.
     - Medium
     - The store is read only for elements below ``N_P``. The multiplier
       checker asserts that every read stays within the rows of the set
       that the slot names.
     - ``top_ax_last_code_set``, ``top_rx_last_code_set``
   * - R9-3
     - A front-end reset cleared the Gray-coded DROPPED count in one step
       that changed several bits, and the core synchronizer could sample
       any mix of them, so a DROPPED read could return a value that was
       never counted.
     - Medium
     - The count crosses through one synchronizer stage more than the
       reset request, and the core copy reads 0 from the request's
       arrival until the link is up again. The ingest checker asserts that
       no sample taken across a step of more than one bit is decoded.
     - ``top_rx_reset_dropped``
   * - R9-7
     - A job is aborted six cycles after the PREADY of its SUBMIT, and
       another context's job is submitted in the next APB transfer. The kill pulse
       came in the cycle in which the wipe activated the aborted job's
       first block, before the wipe's setup stage had marked that block
       killed, and the activation cleared the block's killed bit. The frame
       of killed work ran on unmarked, and the other context's job then
       waited for good for its own first frame.
     - High
     - The wipe checks a kill in the activation cycle against the block's
       tag and drops a block that it hits whole, like a block that the
       setup stage has marked killed.
     - ``top_ax_abort_after_submit``, ``top_ax_abort_before_start_sweep_0``
       to ``_3`` (``make acceptance``)
   * - R9-4
     - A whole-job kill that arrived a few cycles after the feed had taken
       the first beat of a forward frame cut that frame short, and the
       multiplier checker then reported a forward frame without a block
       command. The records were right, and the checker had marked the
       frame's command killed although its frame was already running.
     - Low
     - The checker marks a command started when its frame starts at the
       feed, and a kill no longer marks a started command.
     - ``top_ax_timeout_before_start``
   * - R9-5
     - The random scheduling test armed its read error on the first burst
       of a bin, also when a priority kill had already cut that bin, and
       then expected AXI_ERROR, while an error on killed work is ignored.
     - Low
     - The testbench arms the error again for the bin's next burst when a
       kill has named the bin since its slot was taken.
     - ``top_ax_sched_random_s110``, ``top_ax_sched_random_s115``
   * - R9-6
     - A block command that waits on the wipe's command port when a kill
       names its job is still taken as live work, because the wipe checks
       the kill only in the cycle it takes a command. Its frame waits at
       the feed until some job's next forward frame drops it, so reads of
       an ended job's snapshot can follow its record with no bound while
       the engine is idle, and a bin cut by a priority kill was seen to be
       read for about 6,200 cycles after the kill in
       ``top_ax_sched_random_s110``.
     - Low
     - None in this release. The data and errors of such reads are
       discarded and no record changes. The interface specification gives
       no bound on them.
     - None, found by reading the design
