..
   ==========================================================================
   verification.rst : test plan, test organisation and checks
   ==========================================================================

==================================
Springbok-ACQ Verification Plan
==================================

The block is verified by self-checking SystemVerilog testbenches that run
in the simulator from a random initial state with assertions on. Expected
values come from the fixed-point transaction model in ``dv/model`` or from
an independent NumPy computation, never from the design. The top-level
testbench drives the ports of ``sbk_top_rx`` and ``sbk_top_ax``, and only
the hardest units get a testbench of their own. The same testbenches also
build under Verilator, which measures line and branch coverage.

1. Checks Run in CI
===================

CI runs ``make ci`` on every landing. It runs the six targets of the
following table as one parallel graph (section 1.1), and each of them can
also be run alone.

.. table:: CI targets

   ======== ==================================================================
   Target   Check
   ======== ==================================================================
   lint     Verilator ``-Wall`` and slang on both builds, at the full size and
            with ``SBK_LAYOUT_SIZE``, with the macro models as the RAMs
   elab     Synthesis elaboration of both builds at both sizes, refusing any
            latch outside ``sbk_clock_gate``, combinational loop, undriven
            net or net with several drivers
   test     Every simulation and script test of every testbench folder, in
            parallel
   formal   Every formal proof, in parallel (section 7)
   coverage Every simulation test again under Verilator, with line, branch
            and cover-point coverage of ``rtl/`` against its targets
            (section 8), or on fewer than six cores the part of the runs
            given in section 8.1
   mutants  Every row of the mutant table against its check (section 6)
   ======== ==================================================================

``make acceptance`` runs outside CI.

Every Verilator waiver is in ``lint/waivers.vlt`` with its reason, and slang
runs with the options in ``lint/slang.opts``. Every warning of either tool
fails lint, and slang has no waiver. A lint or elaboration step fails when
its file list is missing.

1.1 Run Time
------------

``make ci`` gives every job of the six targets to one make with ``nproc``
slots: each lint and elaboration step, test, proof, coverage model,
coverage run and mutant row. A coverage model is written as C++ by
Verilator and compiled by a sub-make that takes its compile jobs from the
same slots. Make starts the ready jobs in the order of its list, which is
the coverage models, the equivalence rows and receiver rows of the mutant
table, the coverage runs, the other mutant rows, the tests, the proofs,
and lint and elaboration last. Among the tests and among the coverage
runs, those named in ``LONG_TESTS`` in the Makefile start first, and the
other receiver runs come before the offload runs. Every job runs even when
another fails, and the summaries of the tests, proofs, coverage and
mutants are printed at the end, each of which can fail the run.

Make queues every job that is ready on its first pass over the list and
starts that queue before any job that becomes ready later. Every job of
``make ci`` other than a coverage model or run therefore waits for the two
top-level models. Without that wait, a run of ``make ci`` started its
top-level coverage runs only after every test, proof and mutant row had
ended, so the longest jobs came last.

``.ci/run`` was run in a clean clone of revision ``83b8a0f``, whose RTL
and tests are those of this revision, limited to two cores (``taskset -c
0,1``, so that ``nproc`` gives 2), while the other six cores ran ``make
acceptance`` and then a six-core ``.ci/run``. It passed in 3,259 s (54.3
minutes) with the 30 coverage runs of the small-machine set of section
8.1, against the half hour that CI aims at. Its jobs took 6,398 s of
processor time, so the two cores were busy 98 % of the run. The jobs by
kind and the longest of each, as ``make ci-profile`` lists them from that
run, are given below.

.. table:: Processor time of the two-core run by kind of job

   ================== ===== ============ ==================================
   Kind               Jobs  Processor s  Longest (processor s)
   ================== ===== ============ ==================================
   Tests and proofs   219   3,107        ``top_ax_share_hold`` 99,
                                         ``top_ax_retry_tag_reuse`` 85,
                                         ``top_ax_kill_offsets`` 70
   Mutant rows        38    1,868        C22 (equivalence) 649, O04
                                         (equivalence) 291, C21 251
   Coverage models    3     477          ``tb_rx-layout`` 203,
                                         ``tb_ax-layout`` 201
   Coverage runs      30    946          ``top_rx_reset_capture`` 154,
                                         ``top_rx_capture_overlap`` 131
   ================== ===== ============ ==================================

The receiver's coverage runs spend most of their time capturing a slot at
20.46 MHz, the longest offload tests run the 64-slot windows of the share
tests or sweep kill offsets, and the two longest mutant rows are
equivalence proofs. A two-core run of revision ``c5b1494``, with the same
RTL and kill tests that placed fewer transfers at measured cycles, took
2,258 s (37.6 minutes) while the other cores were busy only for its first
17 minutes, so a two-core run slows by about a third when the rest of the
machine is loaded.

The times of the targets run one after the other, as CI ran them on an
earlier revision, are listed below. They were taken from the files of a
clean clone on the 8-core machine with little other work.

.. table:: CI time with the targets in turn

   ============ ========== ==============================================
   Target       Wall       Note
   ============ ========== ==============================================
   lint         114 s      eight steps, one at a time
   elab         7 s
   test         1,056 s    155 tests, 8,152 s of runs in all
   formal       95 s       20 proofs
   coverage     2,635 s    11 models in 885 s, two at a time, then 148
                           runs in 1,735 s (12,633 s in all)
   mutants      787 s      38 rows, 3,719 s in all, of which the C22
                           proof takes its limit of 600 s
   whole run    78.5 min
   ============ ========== ==============================================

On that revision the jobs added up to about 27,000 core seconds, of which
the coverage runs took 12,600, the tests 8,200 and the mutant rows 3,700,
and no schedule on 8 cores could bring that under about 57 minutes. The
following were tried or examined.

.. table:: Changes tried for the CI time

   =========================== ============================================
   Change                      Result
   =========================== ============================================
   One graph for all targets,  Adopted. The cores no longer idle while lint
   longest jobs first          runs alone, while two models compile or at
                               the end of each target.
   Model compile under make's  Adopted. A model no longer holds a fixed
   job slots                   share of the cores.
   One simulator thread per    Adopted. Side by side on an idle machine,
   test                        ``top_ax_share`` took 76 s of processor
                               time and 51 s of wall time on one thread
                               against 95 s and 57 s with the simulator's
                               default threads, and ``top_ax_dual_short``
                               18 s against 36 s in the same wall time.
   Job times                   Adopted. Every test, proof, coverage model
                               and run and mutant row writes its wall, user
                               and system seconds, and ``make ci-profile``
                               lists the longest of each kind.
   ``OPT_FAST=-O2`` instead of Not adopted. Run side by side,
   -O1                         ``top_rx_dual_short`` took 150 s of user
                               time against 137 s at -O1, and the receiver
                               model took 505 s of CPU to compile.
   ``OPT_FAST=-Os``, the       Not adopted. It costs 55 s more to compile
   compiler's size setting     per top-level model and ran about 4 %
                               faster than -O1 in the side-by-side runs
                               below, a net gain within the scatter.
   -O0 for every file          Not adopted. It saves 94 s of compile per
                               top-level model, but ``top_ax_dual_short``
                               ran about 7 times longer.
   Two output files instead    Not adopted. It saves about 12 s of compile
   of ``nproc``                per top-level model, but a model then
                               compiles on two cores only. On a machine of
                               two cores ``COV_GROUPS`` is 2 anyway.
   ``--threads 2`` for the     Not adopted. The model took as long to
   longest runs                compile, and ``top_ax_dual_short`` had used
                               35 s of processor time, twice the whole run
                               at one thread, when it was stopped unended.
   ``--x-assign fast``         Not tried. The unique X values are drawn
                               once at the start and only read in the
                               evaluation code.
   Toggle coverage off         Already off. Only line, branch and user
                               coverage are collected.
   Three run options of the    No gain. ``top_ax_dual_short`` took 31 to
   simulator of record         40 s with each against 31 s without.
   Shared compile in the       Not adopted. The simulator wrote nothing into
   simulator                   its ``--cache`` folder (every scratch file
                               went to a temporary folder that it removed),
                               so there is nothing to share. Compiling the
                               offload testbench alone (``--lint-only``)
                               took 2.2 s of user time.
   Shorter mutant checks       Adopted for O05 and C16 (section 6.5), about
                               610 s of processor time less.
   Fewer coverage runs on a    Adopted (section 8.1). Below six cores
   small machine               ``make ci`` runs the top-level runs of
                               ``COV_CI_TOP_RUNS`` and the unit runs of
                               ``COV_CI_UNIT_BUILDS`` only.
   =========================== ============================================

The compiler settings were measured on the offload top-level model
(``tb_ax-layout``). It was written once per output layout by Verilator
(24 s of processor time each), and the copies were compiled side by side
by ``make -j2``, five at once, at a load average of 40 to 60, then run at
the same load. The figures are user and system seconds, given in the
following table.

.. table:: Offload coverage model by compiler setting

   ============================================ ========= ===================== =====================
   Setting                                      Compile   ``top_ax_dual_short`` ``top_ax_share_hold``
   ============================================ ========= ===================== =====================
   -O1 (``OPT_FAST=-O1``, ``OPT_SLOW=-O0``,      275 s     16.7 s                196 s
   ``OPT_GLOBAL=-O1``), 8 files, as adopted
   ``OPT_FAST=-Os``                             330 s     16.1 s                189 s
   -O0 everywhere                               181 s     113.1 s               not run
   -O1, 2 files                                 263 s     not run, same code    not run
   -O1, ``--threads 2``                         271 s     stopped after 35 s    not run
   ============================================ ========= ===================== =====================

The ``top_ax_share_hold`` figures are the processor time at which each run
had reached the same point of its log (line 69), where both were stopped.
At the measured difference of about 4 % on the runs, ``-Os`` would save
about 500 s of the 12,600 s of coverage runs and cost about 330 s more to
compile the 11 models. That net gain is within the scatter of runs on a
loaded machine, so -O1 is kept.

With all eight cores, which runs every coverage run, ``.ci/run`` passed in
a clean clone of revision ``4592382``, whose RTL and tests are those of
this revision, in 1,859 s (31.0 minutes), against the half hour it aims
at. Its jobs took 13,805 s of processor time, of which the 187 coverage
runs took 7,476 s and their 12 models 980 s. The full set of coverage runs
thus adds about 7,000 s of processor time to the two-core run above, so a
machine of fewer than six cores runs the part of the coverage runs
described in section 8.1. The per-landing lint, elaboration, tests, proofs
and mutant rows always run in full. The six-core run of ``83b8a0f`` beside
the two-core run ended in 2,271 s with every test, proof and mutant row
passing, but its coverage report stopped on the missing data of
``top_ax_hang_random_s21``, which ``4592382`` lists as failing under
Verilator (section 8.4). After the grouping of combiner stage 2, the
eight-core ``.ci/run`` of revision ``2a93c14`` passed in 2,423 s (40.4
minutes) while a layout run and netlist tests shared the machine, and its
jobs took 17,985 s of processor time.

A profile of a receiver coverage run puts 82 % of its time in the
sequential logic of the design, spread so that no function takes more
than 1.7 %, and 6 % in the assertion controls. Each simulated core cycle evaluates every lane of the
combiner, and in the unrolled loops every iteration also counts its line
and branch coverage.

2. Test Organisation
====================

2.1 Folders
-----------

Each testbench has a folder ``dv/NAME`` with its file list and a
``tests.mk`` fragment. The shared environment classes are in ``dv/tb``,
the transaction model in ``dv/model`` and the bound checker modules in
``dv/checkers``. The testbenches make their inputs from their seeds, and
the NumPy checks of the FFT read the frames that their simulation writes
into its build folder. The macro models and the RAM wrapper assertions in
``dv/macros`` are added to every simulation, so file lists name only RTL
and testbench files.

2.2 Test fragments
------------------

The Makefile includes every ``dv/*/tests.mk``. A fragment adds one test
per line with the ``sim_test`` function and can name tests that are known
to fail::

    $(eval $(call sim_test,fft_random_s7,dv/fft/tb_fft.f,tb_fft,7,sbk_fft,,,+frames=6))
    KNOWN_FAILING += fft_random_s7

The arguments of ``sim_test`` are listed below. Empty trailing arguments
can be left out.

.. table:: Arguments of sim_test

   ========= ===============================================================
   Argument  Meaning
   ========= ===============================================================
   NAME      Test name, unique over the tree, and its folder under build/
   FILES.f   File list, with paths relative to the repository
   TOP       Testbench top module
   SEED      Simulator seed, also the seed of the random initial state
   DUT       Modules whose instances start from random two-state values
   EXTRA     Further sources, such as the C++ transaction model
   DEFINES   Macro names, such as SBK_LAYOUT_SIZE
   PLUSARGS  Run-time plusargs
   ========= ===============================================================

A test that starts the whole design from X is added with
``sim_test_four_state``, which takes the same arguments without DUT::

    $(eval $(call sim_test_four_state,top_rx_four_state,dv/tb/tb_rx.f,tb,96,$(TOP_TB_MODEL),SBK_LAYOUT_SIZE,+SBK_TEST=four_state +SBK_SEED=96 +SBK_KNOWN_OUTPUTS))

A check that is a script, such as a statistical run of the transaction
model, is added with ``script_test``. It takes the test name, the command,
run from the repository, and optional prerequisites such as the model that
the command runs::

    $(eval $(call script_test,stats_false_alarm_short,$(STATS_FALSE) --seeds 4,$(STATS_MODEL)))

The command passes when it exits with 0. Because make splits arguments at
commas, a command that holds a comma is put in a variable first.

A C or C++ model is compiled as C++ by Verilator, so every function that it
exports to the testbench is declared ``extern "C"``.

2.3 Pass criterion
------------------

A test passes when the simulator exits with status 0 and the log holds a
line that begins with ``TEST PASSED``. The testbench prints that line only
after every check has run. An ``$error``, a failed assertion, a missing
line or a run longer than 600 s fails the test.

2.4 Random initial state and seeds
----------------------------------

Every register and memory of the DUT modules starts from random two-state
values drawn from the test's seed, so nothing can rely on an initial value.
The testbench part runs in four states. Each test has one fixed seed, and a
fragment that wants several seeds adds one test per seed with the seed in
its name.

The four-state tests ``top_ax_four_state`` and ``top_rx_four_state`` run
without the two-state start, so every register and memory of the design
starts from X. They require every control output of the top level to be
known at every core cycle from the end of reset on, and the data buses
while their valid is high, and compare the job's record with the model.
The rule and the list of outputs are given in the top testbench's README.

3. Running Tests
================

The test targets are listed below. Every output, including the simulator's
own scratch files, is placed under ``build/NAME``.

.. table:: Test targets

   ============== ==========================================================
   Target         Action
   ============== ==========================================================
   test           Runs every test, up to ``nproc`` at once, and prints one
                  line per test and a final line ``N passed, M failed``
   test-NAME      Runs one test and reports its result
   build-NAME     Compiles one test without running it
   vsim-NAME      Builds and runs the same test under Verilator with line,
                  branch and cover-point coverage into build/NAME
   formal         Runs every proof, up to ``nproc`` at once, prints each
                  proof's result and run time as it ends, and the same
                  summary as ``test``
   ============== ==========================================================

``make test`` exits with a non-zero status when any test fails that is not
known to fail, and when no test is defined.

4. Known Issues
===============

A test that fails when it first lands stays in the suite and is added to
``KNOWN_FAILING`` in its fragment. It still runs on every landing. Its
result is printed as ``KNOWN ISSUE`` and is not counted in ``M``, so it does
not fail CI. A known-failing test that passes is reported so that it can
be taken off the list. Every entry also stands in the known-issues list of
the README with its reason, beside missed targets and features not yet
built.

5. Test Plan
============

The features, invariants and corner cases that verification must show are
listed below with their tests. Rows marked "not yet covered" have no test in
the suite yet, and a test marked as a known issue fails and is listed in its
fragment with the reason. The top-level tests compare every record as
software reads it from its result ring.

.. list-table:: Test plan
   :header-rows: 1
   :widths: 60 40

   * - Item
     - Test
   * - RAM wrappers on every macro kind and in flops
     - ram_wrappers_s1, _s2
   * - FFT bit-exact and against NumPy, both sizes
     - fft_full_s1, fft_layout_s3, and their _numpy checks
   * - FFT/IFFT round trip within its exponent bound
     - model_numpy
   * - Overflow flag on a strong tone, nominal schedule
     - fft_*, model_numpy
   * - Hypothesis count equals the documents' formulas
     - comb_*, model_numpy, top_ax_l5_pilot_k20 and the other mode tests below
   * - Correct combination equals the coherent sum
     - comb_layout_s1, comb_full_s3, comb_limits_*, model_numpy
   * - Every pilot alignment, minority of +1 chips
     - comb_layout_s1, comb_full_s3
   * - Consecutive bins with different plane exponents
     - comb_layout_s1, top_ax_exponent_change
   * - Use case 1: 76 hypotheses, bit-exact records
     - top_ax_dual_short, top_rx_dual_short, top_ax_dual_full (acceptance)
   * - Use case 1: detection statistic within 0.3 dB of double precision from 32 to 45 dB-Hz
     - stats_statistic_error_short, stats_statistic_error (acceptance)
   * - Use case 1: bin time, offload build
     - top_ax_bin_interval_short, top_ax_bin_interval (acceptance)
   * - Bin time of E5a jobs, dual at K = 10 and pilot at K = 20, W = 2,048, offload build, measured against no limit
     - top_ax_bin_interval_e5a_dual, top_ax_bin_interval_e5a_pilot (acceptance)
   * - Every control output known from the end of reset, design started from X
     - top_rx_four_state, top_ax_four_state
   * - L5 pilot mode, 180 accesses per phase
     - comb_*, model_numpy, top_ax_l5_pilot_k20
   * - Use case 2: pilot mode at K = 20 on the L5 20-chip and E5a 100-chip pilot codes
     - comb_limits_*, top_ax_l5_pilot_k20, top_ax_e5a_pilot_k20
   * - Use case 2: data mode at K = 1 and min(N_d, 20) for N_d = 4, 10 and 20, E5a and E5b data codes
     - comb_limits_*, model_numpy, top_ax_e5a_data, top_ax_e5b_data
   * - Use case 2: exhaustive mode, K = 1 and 10 on both channels
     - comb_limits_*, model_numpy, top_ax_exhaustive
   * - Use case 2: false-alarm rate within a factor of two of 10^-2 on noise only, exhaustive mode at K = 6
     - top_ax_false_alarm, stats_false_alarm_short, top_ax_false_alarm_full, stats_false_alarm and stats_false_alarm_layout (acceptance)
   * - Full-code-space running sum, bit-exact, below 2^36 at 40 full-scale terms
     - model_numpy, comb_full_space_*
   * - Full-code-space jobs, K = 1 on one and on both channels and K = 2, injected signal found
     - model_numpy, top_ax_full_space_short
   * - Use case 4: cold start at 38 dB-Hz over the full code space, 95 % of seeded trials, misses printed
     - top_ax_cold_start_short, top_ax_cold_start_engine and top_ax_cold_start_model (acceptance)
   * - Equivalent hypotheses tie and report the lowest index, pilot and dual mode, K = 1 included
     - top_ax_tie_rule
   * - Signal recovered on a random 100-chip pilot code
     - top_ax_e5a_pilot_s41 to _s50, top_ax_e5a_pilot at seed 24
   * - Noise code unlike the job codes
     - top_ax_dual_short
   * - Data secondary-code boundary inside the K-block
     - top_ax_sec_boundary
   * - Code-Doppler slip of one sample over ten periods
     - top_ax_code_slip
   * - Window wrapping the code period
     - top_ax_window_wrap
   * - Exponent overflow on a strong signal, retried
     - top_ax_overflow_retry, top_ax_retry_order
   * - Bins commit in index order after a discard
     - top_ax_retry_order
   * - Each reset alone in mid-capture, capture after it
     - top_rx_reset_capture
   * - Core reset in mid-job, no PREADY for an access held through it, access in the first cycle after
     - top_ax_reset_midjob, top_rx_reset_midjob
   * - Core reset with reads outstanding
     - top_ax_reset_midjob, top_ax_reset_outstanding
   * - Read error naming the failing bin
     - top_ax_axi_error
   * - Submission refusals with PSLVERR
     - top_ax_submit_refusals, top_rx_submit_refusals, top_ax_snapshot_length, top_rx_source_reserved
   * - Code set and slot kept while a queued job names them
     - top_ax_rewrite_while_queued, top_rx_rewrite_while_queued
   * - Code set 15 named as a pilot, data, noise and dual set, every code-store access within its depth
     - top_ax_last_code_set, top_rx_last_code_set
   * - Joined 22 ms capture and a job on it
     - top_rx_joined_capture, top_rx_full_space_joined
   * - Full-code-space bins of 20 blocks, both builds
     - top_ax_full_space_long, top_rx_full_space_joined, and their _full runs (acceptance)
   * - Full-code-space bin killed while open, retried
     - top_ax_full_space_retry
   * - Full-code-space bins between windowed bins
     - top_ax_full_space_mixed
   * - Window writes of the next bin held until the previous bin has read their phases, pilot mode at K = 20 on the E5a pilot code with W = W_MAX
     - top_ax_interlock_window
   * - Full-code-space header held until every bin has been read, within its job and after another context's windowed job
     - top_ax_interlock_full_space
   * - No full-code-space plane write while another bin is open in the combiner (``assert_full_write_alone`` in ``sbk_xmul_checker``)
     - top_ax_interlock_full_space, top_ax_full_space_short, _long, _retry, _mixed, top_rx_full_space_joined
   * - Abort whose kill lands on the cycle in which the combiner takes a bin header, the header taken in the cycle of its own kill at least once in six rounds, the next jobs of both contexts bit-exact
     - top_ax_kill_header_cycle
   * - Peak list, threshold and record against an independent reference, back-to-back results, kills, and a job ending right after its noise pass
     - peak_s1, peak_s2, peak_layout_s3, peak_early_end_s4
   * - Abort while the combiner buffer fills, queued jobs flushed, another context's job completes
     - top_ax_abort_combiner, top_ax_sched_abort, top_ax_sched_ring_full
   * - Use case 3: 4:2:1:1 shares in every 64-slot window
     - top_ax_sched_shares (one job each), top_ax_share (queues kept full), top_ax_share_rotated (weights 1:1:2:4)
   * - Use case 3: priority job started within one slot during a speculative bin
     - top_ax_sched_priority, top_ax_priority
   * - Use case 3: priority job submitted while its context's last job still commits
     - top_ax_priority_queued, top_ax_priority_queued_start (timed against one slot, known failing)
   * - Use case 3: priority job of a second priority context during the first one's speculative bin, timed against one slot
     - top_ax_priority_two
   * - Use case 3: three priority contexts submitting within one slot beside a backlogged context, each start at the slot boundary after the one before, in submission order, priority contexts in turn
     - top_ax_priority_three
   * - Throughput lost when a held boundary ends with no slot for the priority job, because its ring fills, records bit-exact
     - top_ax_priority_hold_idle
   * - Next priority job begun during its context's last bins, with an abort at its submission or first slot, a timeout due after the last bin is taken, and no ring entry free for the old job's record
     - top_ax_priority_overlap (known failing)
   * - A held priority context and a priority context with a full ring that is not read, the other contexts kept getting slots
     - top_ax_priority_ring_error, top_ax_priority_ring_full
   * - A begun priority job that waits for its first slot goes ahead of two backlogged priority contexts while an older begun priority job cannot issue behind a full ring, and again once that ring is read
     - top_ax_priority_blocked_oldest (fails under the coverage simulator only, section 8.2)
   * - Use case 3: priority job on each context while another priority context's last bin waits in the sequencer, the last bin killed and run again, the start timed against one slot
     - top_ax_priority_last_kill
   * - Priority job and abort while a context of weight 1 holds an early turn
     - top_ax_priority_early_turn
   * - Use case 3: isolation under abort, timeout, read error and retries, other contexts equal to solo runs
     - top_ax_isolation_abort, top_rx_isolation_abort, top_ax_isolation_timeout, top_rx_isolation_timeout, top_ax_isolation_axi_error, top_ax_sched_abort, top_ax_sched_timeout, top_ax_sched_mix, top_ax_sched_random, top_rx_sched_isolation
   * - Read error on a preempted bin, ignored and taken again when the bin runs
     - top_ax_sched_random_s110, top_ax_sched_random_s115
   * - Overflow retry in one context, others untouched
     - top_ax_overflow_isolation
   * - Partitions and the new modes' submission limits
     - top_ax_sched_partition
   * - Receiver slots raced by a joined capture and by jobs naming foreign or invalid slots
     - top_rx_slot_race
   * - A capture refused while another capture runs, of another context or of its own, retried to valid with a job on it, a release of a valid slot during another context's capture, and a release in mid-capture by another context and by the owner
     - top_rx_capture_overlap
   * - Captures and releases against the slot partition, and commands that name no slot
     - top_rx_capture_partition
   * - Release of one slot of a joined capture while slot 0 fills, and a front-end reset that cuts a joined capture
     - top_rx_joined_capture
   * - Read error on the first burst of any bin with every context busy
     - top_ax_axi_error_busy, top_ax_axi_error_busy_s52
   * - Job end of one context waiting behind another context's ring write, with the next job queued
     - top_ax_end_behind_record
   * - Register reset values, fields and access types
     - top_ax_reg_map, top_rx_reg_map, top_ax_regs_map, top_rx_regs_map
   * - Register header against the register tables
     - top_ax_reg_header, top_rx_reg_header
   * - Interrupt masking and W1C clearing
     - top_ax_irq_mask, top_rx_irq_mask, top_rx_regs_rings
   * - Ring full holds the context, others go on
     - top_ax_ring_full, top_rx_ring_full
   * - Ring wrap and entry addresses
     - top_ax_ring_wrap, top_rx_ring_wrap, top_rx_regs_rings
   * - Abort with a full ring, records held in order
     - top_ax_flush_full_ring, top_rx_flush_full_ring
   * - Result-ring write error latched per context, entry freed and context held
     - top_ax_ring_error, top_ax_regs_ring_error
   * - Core reset during a ring write, no ring write in the drain window
     - top_ax_reset_ring_write
   * - Discarded bin with later bins issued and run again under the same tag, noise pass retried, job ends OK
     - top_ax_retry_reissue
   * - Job number wrapping past an aborted job's tag after 257 one-bin jobs
     - top_ax_retry_tag_reuse
   * - Discard and priority arrival in the same cycle
     - top_ax_retry_priority_race
   * - Priority arrivals at every offset of another context's running bin
     - top_ax_priority_offsets
   * - 4:2:1:1 shares with a full ring, a held context and write latency up to 600 cycles
     - top_ax_share_hold
   * - RING_TAIL past the head or behind the tail, and RING_SIZE shrunk, while a job's last bin runs, the write completing before the job end and the record
     - top_ax_ring_tail_rewrite, top_rx_ring_tail_rewrite
   * - Priority kill of a speculative bin at every offset from 0 to 200 cycles after a discard, a second discard while the first rerun is in flight, records bit-exact
     - top_ax_kill_offsets, _mid, _wide and _far (0 to 12 every cycle, 13 to 23 every second cycle, 32 to 200 every 16), top_ax_kill_offsets_sweep_0 to _7 (acceptance, every cycle)
   * - Priority arrival at every cycle around a discard in the discarding context, its kill landing up to the discard
     - top_ax_kill_own_context (every third cycle from 36 before the discard to 3 after), top_ax_kill_own_context_sweep (acceptance, every cycle to 4 after)
   * - Aborts of two contexts as a third context's job starts, and an abort, timeout or read error of one context against another context's job start, every SUBMIT at its planned offset from the kill, every record bit-exact and no job left without a record
     - top_ax_abort_pair_start, top_ax_kill_before_start, top_ax_timeout_before_start, top_ax_axi_error_before_start (every cycle from 40 before the kill to 60 after), top_ax_abort_before_start_sweep_0 to _3 and the same for timeout and axi_error (acceptance, every cycle from 200 before to 1,199 after). Before an abort the SUBMIT and the ABORT share the one APB master, so the offsets from 26 to 6 cycles before the kill are left out and an abort is swept up to 27 cycles before its kill and from 5 before it on
   * - Abort inside a forward frame starved of snapshot reads, or fed at full rate, with another context's job queued behind it, both records bit-exact and no job left without a record
     - top_ax_starved_kill, top_ax_full_rate_kill (abort from 1,100 to 1,900 cycles after the victim's first read burst, every 100th cycle)
   * - Random aborts, timeouts and read errors with another context's job submitted close to the kill, under random weights, priority bits and read latency up to 600 cycles, every record bit-exact, no job left without a record, and the victim killed unless a timeout finds its last bin committed within its bound
     - top_ax_hang_random (30 rounds), top_ax_hang_random_s21, _s1, _s27 and _s26 (each with a round whose starting job requests its first burst before the last beat of a frame killed at the FFT input and follows that frame there, checked with +SBK_FILL_ROUNDS)
   * - Aborts of two contexts in consecutive APB transfers inside a forward frame fed at full rate, with a third context's job submitted 70 cycles later, every record bit-exact and no job left without a record
     - top_ax_abort_pair_full_rate (aborts from 1,100 to 1,900 cycles after the victim's first read burst, every 100th cycle)
   * - Abort 0 to 29 cycles after the PREADY of a submission, while the job's first block is on its way to the wipe, with another context's job submitted in the next APB transfer, the victim ABORTED or FLUSHED up to 19 cycles and ABORTED from 20, both records bit-exact and no job left without a record
     - top_ax_abort_after_submit (every cycle, each gap measured)
   * - Timeout behind a full ring, against an abort and while held
     - top_ax_timeout_cases
   * - Abort, timeout and read error before the noise pass commits, records word for word
     - top_ax_noise_pass_end, top_rx_noise_pass_end
   * - Counter clear at every offset of a ring write, both builds
     - top_ax_counter_clear, top_rx_counter_clear
   * - Idle FFT cycles at job boundaries, one context and four at 4:2:1:1, records bit-exact
     - top_ax_boundary_idle_one, top_ax_boundary_idle_four (jobs of 6 bins), top_ax_boundary_idle_four_full (acceptance, jobs of 12 bins)

Full-length jobs and the sweeps over seeds run outside CI in ``make
acceptance``.

5.1 Cold Start
--------------

Each cold-start trial places an L5 signal at a random code phase, secondary
period and Doppler over 21 bins of 500 Hz, and runs a full-code-space job
with ``K = 1``, ``B = 20`` and both channels. A trial counts as found when the
strongest peak of the record lies within one bin of the bin nearest the
injected Doppler and within one sample of the injected code phase. Every
miss is printed with the seed, the trial, the injected phase and bin, the
statistic at that cell and the statistic that it lost to. The test fails
below 95 % of its trials.

A full-size trial is about 10.6 million core cycles on the engine, so the
acceptance run splits the work. ``top_ax_cold_start_engine`` runs four
trials on the engine and compares each record with the model bit for bit.
``top_ax_cold_start_model`` runs 100 seeded trials on the model alone, which
stands for the engine only while the engine test passes on the same
configuration. ``top_ax_cold_start_short`` runs the same test at the layout
size in the per-landing target, with five bins, one engine trial and three
model trials. The layout size has one eighth of the samples per period,
and its C/N0 is raised by 9 dB for that. The layout replica keeps less of
the signal than the drop in samples accounts for (section 4 of
``dv/tb/README.rst``), so the short test runs about 2.7 dB harder than
38 dB-Hz at the full size.

5.2 Statistical Acceptance
--------------------------

The statistics run on the engine where the run time allows, and otherwise
on the transaction model, which stands for the engine only on a
configuration where the two have matched bit for bit. The model runs are
driven by the scripts in ``dv/stats``, which generate their own tiered L5
signals and noise in 4-bit codes with the levels of the testbench (noise
deviation 6 per component), load the code sets, snapshot and descriptor
into the model's command-line driver and read back the record and the
per-phase results. Each run has a short form in ``make test`` and a sweep
in ``make acceptance``. Every run is seeded, so its figures repeat.

The false-alarm rate of use case 2 is measured on noise only in exhaustive
mode at ``K = 6``, which tests 32 sign patterns per phase. The threshold
factor follows the lead paper's approximation ``ln N_eff = 0.6 K - 0.42``
(natural logarithm) with ``T = K ln(N_eff / P_fa)``, which gives
``T = 46.711`` for ``P_fa = 10^-2``. The descriptor holds ``T`` with 4
fractional bits, and the tests round it to the nearest step, 747/16 =
46.6875, which raises the predicted rate by 0.4 %. Because the noise mean
is ``2 sigma_n^2``, the threshold is ``93.4 sigma_n^2``. The measured rate
is the sum of record word 4 over the phases searched, that is the committed
bins times ``W``. The bins of a job lie 1 kHz apart, so that their block
correlations are uncorrelated. The runs are listed below, and each one
fails when its rate lies outside 0.5 % to 2 %.

.. table:: False-alarm runs

   ========================= ======== ======= ==================== ===========
   Test                      Runs on  Size    Jobs and bins        Phases
   ========================= ======== ======= ==================== ===========
   top_ax_false_alarm        Engine   Layout  4 jobs of 16 bins    16,384
   stats_false_alarm_short   Model    Full    4 jobs of 8 bins     65,536
   top_ax_false_alarm_full   Engine   Full    4 jobs of 8 bins     65,536
   stats_false_alarm         Model    Full    200 jobs of 8 bins   3,276,800
   stats_false_alarm_layout  Model    Layout  400 jobs of 16 bins  1,638,400
   ========================= ======== ======= ==================== ===========

The engine runs also compare every record with the model, so they show
that the model stands for the engine on this configuration at both sizes.
The model runs give the rate with a 95 % interval taken from the spread
between jobs, which holds the error of each job's noise mean and the
correlation of neighbouring phases as well as the count. They also give
the rate of the same threshold on exact complex Gaussian operands of unit
power, which separates the lead paper's approximation from the engine.
``stats_false_alarm_layout`` repeats the configuration of
``top_ax_false_alarm`` over 400 jobs and reports the spread of a run of four
jobs, which is the confidence of that short test.

The accuracy of the detection statistic of use case 1 is measured by
``statistic_error.py``. It runs a dual L5 job at ``K = 10`` and the full
size with one bin, matched to the signal's Doppler and code Doppler, on
the model and on an independent double-precision NumPy implementation of
the datapath specification fed the same 4-bit samples. The NumPy path
resamples at the exact Catmull-Rom positions (with the full 30-bit
fraction), removes the carrier with the exact phase ``j f_b``, correlates
the overlapping ``2 N_P``-sample blocks against the zero-padded replica by
FFT and forms the hypothesis sum of the dual mode in double precision. At
the injected phase and bin, the model's statistic word, taken as
``mantissa 2^(exponent - 64)``, is compared with the NumPy ``|S|^2`` of the
hypothesis that the model's combination word names, scaled by ``(16 x 127
x 65536)^2`` for the resampler's factor of 16, the carrier table's amplitude
and the replica chip. The script reports whether that combination is the
injected one. Each difference must lie within 0.3 dB. The sweep runs 32 to
45 dB-Hz in steps of 1 dB with five seeds each, and the short run 32, 38
and 45 dB-Hz with one seed. The model matched the engine bit for bit on
dual L5 jobs at ``K = 10`` in ``top_ax_dual_short`` (layout size) and
``top_ax_dual_full`` (full size, acceptance).

The figures of the last runs are listed below with their make targets.

.. table:: Statistical results

   ============================ ================ ===============================
   Test                         Target           Result
   ============================ ================ ===============================
   top_ax_false_alarm           make test        0.0101, 166 of 16,384 phases
   stats_false_alarm_short      make test        0.0102 over 65,536 phases
   top_ax_false_alarm_full      make acceptance  0.0109, 712 of 65,536 phases
   stats_false_alarm            make acceptance  0.01035, 95 % interval 0.0102
                                                 to 0.0105, against 0.0103 on
                                                 Gaussian operands
   stats_false_alarm_layout     make acceptance  0.0103, one run of four jobs
                                                 spreads by 12.9 % (one standard
                                                 deviation), no run of 100
                                                 outside the factor of two
   stats_statistic_error_short  make test        0.021 dB at most, 3 cells
   stats_statistic_error        make acceptance  -0.016 to +0.021 dB, 70 cells
   ============================ ================ ===============================

The spread of ``top_ax_false_alarm`` puts the limits of its check 3.9
standard deviations below and 7.8 above the expected rate, so a correct
engine fails it with a probability well below 10^-3. Every job's noise mean
is taken over ``N_P`` lags. At the layout size the rate of a single job
spreads by 24 %, and the error of its noise mean gives about 60 % of that
variance, so a single job would be a weak test. In 69 of
the 70 cells of ``stats_statistic_error`` the model's combination is the
injected one. In the remaining cell (33 dB-Hz, seed 1004) noise made
another hypothesis win at the injected phase, in the model and in NumPy
alike, and the comparison is made on that hypothesis, because the model
reports only the winning statistic of a phase.

5.3 Idle Cycles at Job Boundaries
---------------------------------

The cost of the scheduler's turn at a job boundary is measured on the
FFT input and the slot interface, in the offload build at the layout size.
The tests keep three pilot jobs of 12 bins at ``K = 1`` queued in each
active context and submit a new one for every record read, so every
context stays backlogged, and they run for as many slots as 8 jobs take
with one context and 16 jobs with four. In CI, ``top_ax_boundary_idle_four``
runs jobs of 6 bins over 112 slots, which still gives 16 boundaries, and
``top_ax_boundary_idle_four_full`` runs the jobs of 12 bins over 208 slots
in ``make acceptance``. A span starts in the cycle in which the
sequencer takes a slot and ends at the first beat of the next slot's first
forward frame at the FFT input. It is counted only when the next slot's
job had been submitted before the span started. An idle cycle is a cycle
of a span in which the FFT input takes no beat. An empty cycle is one in
which the sequencer holds no slot and no slot command is offered. A span
is a job boundary when its first slot is the last slot taken of its job, a
switch when the next slot belongs to another context, and otherwise a step
within a job. Each test fails when it sees no boundary or no step, or, with
four contexts, fewer than eight boundaries or no switch, and it compares
every record with the model. The run total counts the idle cycles from the
first span to the end of the last.

The figures below were measured by ``make test-top_ax_boundary_idle_one``
and ``make test-top_ax_boundary_idle_four`` with each rule, when the
latter ran the jobs of 12 bins that ``make SBK_ACCEPTANCE=1
test-top_ax_boundary_idle_four_full`` now runs. "Held" is the
earlier rule, in which the slot always waits for the turn's holder, and
"early" is the rule of the interface specification, section 2.6. Every figure is in
core cycles.

.. table:: Idle cycles at job boundaries

   ======== ===== ========== ========== ========== ======== ========== ========
   Contexts Rule  Boundaries Idle per   Empty per  Idle per Run cycles Run idle
                             boundary   boundary   switch
   ======== ===== ========== ========== ========== ======== ========== ========
   1        Held  8          1,190      2,142      (none)   248,602    19,226
   1        Early 8          1,190      2,142      (none)   248,602    19,226
   4        Held  16         1,150      1,071      676      638,434    91,618
   4        Early 16         730        268        676      631,727    84,911
   ======== ===== ========== ========== ========== ======== ========== ========

A step within a job idles the FFT for about 110 cycles. A switch idles it
for 676 cycles on average, because a slot of another job enters only an
empty sequencer and its snapshot reads start then. At a boundary the
holder's next job is ready about 2,140 cycles after the sequencer empties,
so the held rule idles the FFT for 1,190 cycles, or about 2,220 when the
job ended on the first slot of its turn. With one context the early rule
has nothing to move. With four, the same 207 spans took 6,707 fewer cycles,
1.1 % of the run. The boundaries that still idle are those of context 1
while context 2's early turn is outstanding.

The table was measured on an earlier revision. On the RTL of this
revision, ``top_ax_boundary_idle_one`` gives 1,193 idle and
2,144 empty cycles per boundary (19,265 idle of 248,641 run cycles), and
``top_ax_boundary_idle_four_full`` gives 732 idle and 268 empty cycles per
boundary and 677 idle cycles per switch (85,057 idle of 631,873).

5.4 Bin Time
------------

The bin time is the worst interval between consecutive bin commits of one
job of four bins on ``job_bus``, measured at the full size in the offload
build with W = 2,048 and random AXI read latency up to 600 cycles. Only the
dual L5 job at ``K = 10`` of use case 1 is held to a figure, the 280,000
core cycles of the requirements. The requirements state no bin time for the
E5a jobs, so their tests report the interval and fail only on a record
mismatch, a missed signal or a missing commit.

Section 5.2 of the unit specification calculates that dual mode at
``K = 10`` and pilot mode at ``K = 20`` on the E5a 100-chip pilot code take
20 combiner cycles a phase, which holds the FFT for about ``W c - 3 N / 4 =
16,384`` cycles a bin. The calculated bin time of the dual E5a job is the
measured dual L5 bin time, which has the same frames and no hold, plus that
hold. The calculated bin time of the pilot E5a job is its span of 40 frames
(327,680 cycles) plus the hold. The measured and calculated figures are
listed below.

.. table:: Bin time at the full size

   ============================= ========== ======== ========= ========== ========
   Test                          Mode, K    Measured Hold,     Calculated Limit
                                                     measured
   ============================= ========== ======== ========= ========== ========
   top_ax_bin_interval           Dual L5,   245,850  None      None       280,000
                                 10
   top_ax_bin_interval_e5a_dual  Dual E5a,  262,196  16,346    262,234    None
                                 10
   top_ax_bin_interval_e5a_pilot Pilot E5a, 344,143  16,463    344,064    None
                                 20
   ============================= ========== ======== ========= ========== ========

The figures are in core cycles and were measured by ``make acceptance``
(each test alone with ``make SBK_ACCEPTANCE=1 test-NAME``). The measured
hold is the E5a bin time less the dual L5 bin time or the 40-frame span.
Each measured hold lies within 0.5 % of the calculated 16,384 cycles. The
last interval of each job is about 8,190 cycles shorter than the others
and is not the worst. The dual E5a bin time lies below 280,000 cycles,
although no limit applies to it, while the pilot E5a bin of ``K = 20``,
which integrates twice as many periods, takes 344,143 cycles.

5.5 Priority Starts
-------------------

The priority tests time a start on ``slot_bus``, from the setup phase of
the SUBMIT write to the cycle in which the sequencer takes the job's noise
pass. One slot is the gap between two consecutive bins of one job of the
same configuration (pilot mode, ``K = 2``, W = 64), which is 3,081 core
cycles at the layout size. A noise pass that follows another context's slot
enters an empty sequencer and takes about 4,170 cycles, so
``top_ax_priority_three`` holds only the first start to that cycle count.
A later start must come at the slot boundary after the start before it, or
after its own submission when that is later, and any slot taken in between
must be killed and run again. Jobs that wait for the same boundary start
in the order of their submissions, checked where the SUBMIT writes are
more than 20 cycles apart, the spread within which the interface
specification lets jobs begin in either order.

``top_ax_priority_hold_idle`` counts the idle FFT cycles from the cycle in
which the sequencer takes the first job's last bin to the first FFT beat of
the next slot, which belongs to the backlogged context because the ring is
full by then. The requirements give no figure for it.

The figures below were measured by ``make test`` on this revision, and
each test can be run alone (``make test-NAME``).

.. table:: Priority start figures

   ================================ ================================================ ======================
   Test                             Measured                                         Target
   ================================ ================================================ ======================
   top_ax_priority_three            First start 1,054 to 2,114 cycles after the      Within one slot, in
                                    first submission. Later starts at the next       submission order
                                    boundary, 4,167 cycles after the start before,
                                    with no slot between, in submission order
   top_ax_priority_two              2,114 cycles after the submission in each of     Within one slot
                                    four rounds
   top_ax_priority_hold_idle        1,250 to 1,255 idle FFT cycles and 2,134 to      None stated
                                    2,139 empty sequencer cycles per held boundary,
                                    the boundary held 8,405 to 8,410 cycles until
                                    the last bin committed
   top_ax_priority_last_kill        2,114 cycles after the submission in each of     Within one slot
                                    eight rounds, the other priority context's
                                    last bin killed and run again
   top_ax_priority_blocked_oldest   1,259 to 6,964 cycles after the submission,      Ahead of the turn
                                    no bin of another context kept before it, in
                                    eight rounds, four of them behind a blocked
                                    older job. One round fails under the coverage
                                    simulator (section 8.2)
   ================================ ================================================ ======================

6. Mutants
==========

Thirty one-line faults are drawn across the unit folders by
``scripts/draw_mutants.py``, half of them on control lines, and eight more
in the scheduler and register folders (section 6.4). The draw uses
``shuf`` with a fixed random source, so it can be repeated, and each site
takes its fault from a fixed list of operators. The table
``dv/mutants/mutants.tsv`` holds each row's id, file, line, old text, new
text and check. Control rows have ids starting with ``C`` and the others
ids starting with ``O``. The id of a row that has left the table is not
given again.

The table is committed before any run, and later draws only add rows
(``--add``, with ``--fill 30`` to bring the table back to thirty rows with
control rows as near half as the draw allows). A row leaves the table only
if it does not build or its line is gone. When an edit elsewhere in a file
moves a row's line, the row's line number is changed to where its unchanged
text now stands, because the runner refuses a line that no longer reads as
drawn. ``scripts/run_mutants.sh`` applies each mutant to a copy of the tree
under ``build/mutants``, compiles its test first and then runs it. A
compile failure is reported as a build error, never as a kill, and a
wall-clock time-out decides nothing, while a failure of a testbench's cycle
watchdog is a kill. ``make mutants`` runs every row, ``nproc`` at a time,
and fails on a survivor, a build error, an undecided row or more than two
waivers. An equivalence row of ``dv/mutants/open.tsv`` stops after
``MUTANT_OPEN_SECONDS`` (600 s) and is reported as undecided. Any other
equivalence row stops after ``MUTANT_EQY_SECONDS`` (3,600 s) and then
fails, so that a proof which no longer ends is reported instead of holding
up CI.

Each row runs only its own check, and the check is the shortest existing
test that kills the row. A shorter test replaces a row's check only after
the row was run against it with ``scripts/run_mutants.sh --row ID`` and
was killed (section 6.5).

6.1 Rows that left the table
----------------------------

Six rows have left the table. They are listed in the following table.

.. table:: Rows removed from the mutant table

   ===== ============================ ==========================================
   Row   Drawn line                   Reason
   ===== ============================ ==========================================
   O10   rtl/xmul/sbk_xmul_pkg.sv:35  Does not build, because the fault gives
                                      two members of ``sbk_spec_e`` the same
                                      value
   C06   rtl/sched/sbk_sched.sv:589   Line gone with the rewritten scheduler
   C10   rtl/sched/sbk_sched.sv:411   Line gone with the rewritten scheduler
   C12   rtl/sched/sbk_sched.sv:458   Line gone with the rewritten scheduler
   C13   rtl/sched/sbk_sched.sv:166   Line gone with the rewritten scheduler
   O09   rtl/sched/sbk_sched.sv:500   Line gone with the rewritten scheduler
   ===== ============================ ==========================================

The text of C06 (``if (jobs.end_ready) begin``) still occurs inside a
longer statement of the new scheduler, but no line reads as drawn, so the
row was not followed.

6.2 Second draw
---------------

With the five scheduler rows gone, the table held 11 control rows and 13
others. A second draw with ``--add --fill 30`` added the control rows C16
to C19 and the rows O16 and O17, so the table holds 15 of each. It took
its sites from the current unit folders, the register unit and the new
scheduler files included, and left out ``sbk_comb_stage1.sv``,
``sbk_comb_stage2.sv``, ``sbk_sched_check.sv`` and ``sbk_fft_twiddle.sv``
(``--exclude``), whose pipelines were being rearranged for timing, so that
new rows do not fall on lines about to move. No row landed in
``rtl/sched`` or ``rtl/regs``. The rows were committed before they were
run.

6.3 Results
-----------

The last run took all 38 rows inside the CI graph (``make ci``) of a clean
clone of this revision, with the default time limits, and decided every
row. The outcome of each kind of check is given in the following table.

.. table:: Mutant outcomes

   ============ ===== ==========================================================
   Outcome      Rows  Ids
   ============ ===== ==========================================================
   Killed       31    C01 to C03, C05, C07 to C09, C11, C14 to C21, C23, O02,
                      O05, O06, O08, O12 to O21
   Equivalent   5     O01, O04, O07, O11 and C22, each by
                      ``formal/mutants/ID.eqy``
   Waived       2     C04 and O03, with the reasons given in the table
   ============ ===== ==========================================================

Before that run, C19 and O08 were moved to lines 437 and 191 of
``rtl/peak/sbk_peak.sv``, where their unchanged text stands since slot
numbers were added to the peak unit.

The first run left ten survivors. O15 was resolved by the new test
``fft_saturate_layout_s8``, O01, O04, O07 and O11 by equivalence runs, and
C04 and O03 by the two waivers. O08 changes the peak unit's comparison with
list entry 0 for a result that follows another in the next cycle, which the
combiner never produces at the top level, so the peak unit's own
testbench kills it in ``peak_s1``. The other survivors of that run were
scheduler rows that have since left the table.

C16 lets the wipe unit's request list take an entry on every cycle in which
the reader is ready, with or without a request. The list tags are used
only to drop the beats of killed work, so a job without an abort passes
(``top_ax_dual_short``). After an abort, later beats meet stale entries
marked killed and are dropped, and ``top_rx_isolation_abort`` stops on its
cycle watchdog with five jobs outstanding. ``top_ax_sched_mix`` also kills
it.

6.4 Scheduler and register rows
-------------------------------

The scheduler and register folders had no rows after their rewrite (slot
numbers in the tag, the early turn of the deficit round robin and the
parked records in ``sbk_regs_park.sv``). A third draw,
``--add --count 8 --unit sched --unit regs``, added C20 to C23 and O18 to
O21. The two folders hold 614 of the 2,158 lines that the draw can mutate,
so a draw of thirty across every unit would have given them 8.5 rows, and
the even count below that was taken. The rows were committed before they
were run. Their checks are given in the following table.

.. table:: Scheduler and register rows

   ===== ================================== =============================== ============================
   Row   Line                               Fault                           Check
   ===== ================================== =============================== ============================
   C20   rtl/sched/sbk_sched.sv:777         Credits of a context with       ``top_ax_sched_shares``
                                            work cleared
   C21   rtl/sched/sbk_sched_check.sv:203   Rate span loaded on every       ``top_ax_sched_mix``
                                            step but its own
   C22   rtl/sched/sbk_sched.sv:822         Kill ``whole_job`` reset to 1   ``formal/mutants/C22.eqy``
   C23   rtl/regs/sbk_regs.sv:686           Abort left pending once taken   ``top_ax_isolation_abort``
   O18   rtl/sched/sbk_sched_job.sv:421     Job timer never started         ``top_ax_sched_timeout``
   O19   rtl/regs/sbk_regs_counters.sv:69   Record sums restarted at        ``top_rx_regs_rings``
                                            every ring write
   O20   rtl/sched/sbk_sched_job.sv:538     No draining after a kill        ``top_ax_timeout_cases``
   O21   rtl/sched/sbk_sched_check.sv:372   Receiver source 3 accepted      ``top_rx_source_reserved``
   ===== ================================== =============================== ============================

C21 leaves the rate span of the previous descriptor in the snapshot length
check, so a job that follows a longer one is refused. The new test
``top_ax_snapshot_length`` submits long and short jobs in turn with exact
lengths and with one sample less, and kills it as well. O21 accepts the
reserved source 3, which names no slot. ``top_rx_source_reserved`` expects
``BAD_SOURCE`` for it from a context that owns both slots, then runs the
same job from slot 0. C23 keeps the aborted context's abort pending, so
the next submission to that context waits for ever, and the APB cycle
watchdog of ``top_ax_isolation_abort`` stops the test. O20 lets an abort
near a timeout end the job as ABORTED where the timeout came first, which
``top_ax_timeout_cases`` reports.

C22 changes only a reset value. The kill bus is valid for one cycle, and
every reader (the scheduler itself, ingest, wipe and the peak unit) takes
``whole_job`` only with ``valid``, which resets to 0, while ``whole_job``
is loaded again in the first cycle after reset. The proof top
``formal/mutants/C22_kill_seen.sv`` holds the receiver build's scheduler
and gives ``whole_job`` out under ``valid``, so the proof relies on that
reading rule of the kill bus, which the readers were checked by hand to
follow. The job engines, the descriptor check and the queue RAM hold no
changed line and are kept as the same black boxes on both sides.

The proof splits into 513 partitions. Both partitions that read the
changed register (``kill_whole_job`` and ``valid_late``) are proved by the
``sat`` strategy, and so are 510 others. The partition of
``submit.code_busy`` holds none of the kill logic, only an OR of matched
registers, but the ``sat`` strategy does not finish it. That strategy is
therefore limited to 60 s per partition, and a second strategy runs
property-directed reachability (``abc pdr``) on what it leaves open, which
proves that partition in 2 s. With both, ``formal/mutants/eqy_mutant.sh
C22`` proved C22 equivalent in 37 minutes of wall time and 19 minutes of
CPU time, with three jobs on a loaded machine, and the CI run of section
6.3 proved it again. C22 has left ``dv/mutants/open.tsv``.

6.5 Checks by run time
----------------------

A row that is killed late costs as much as its test runs to the kill. The
rows whose test ends only on a record watchdog of 20 million core cycles
were run against shorter existing tests with a lower watchdog, each in a
copy with ``scripts/run_mutants.sh --row ID``. The checks that changed are
given in the following table, with the processor time of the row (user
and system seconds of the whole row, copy and compile included).

.. table:: Rows moved to a shorter check

   ===== ============================== ============================== =====================
   Row   Former check                   Check                          Processor time
   ===== ============================== ============================== =====================
   O05   ``top_ax_dual_short``, killed  ``top_ax_end_behind_record``,  174 s to 36 s
         by the record watchdog at 20   killed by its record watchdog
         million cycles                 at 1 million cycles
   C16   ``top_rx_isolation_abort``,    ``top_ax_retry_tag_reuse``,    about 540 s to 70 s
         killed by the cycle watchdog   killed by its record watchdog
         with five jobs outstanding     at 2 million cycles
   ===== ============================== ============================== =====================

O13 reads one bit past the float unit's input (``i <= WIDTH``). After
the combiner stages were split into lane modules, ``comb_all_layout_s5``
no longer caught it, and ``comb_layout_s1`` and ``comb_mode_rate_s23``
do, each run against the row with ``scripts/run_mutants.sh --row O13``.
After the slots and trial lanes of stage 2 were grouped,
``comb_layout_s1`` survived the row in a full run of ``.ci/run``, and
``comb_layout_s2`` caught it in the mutated copy, with a wrong noise mean
and wrong statistics. Its check is now ``comb_layout_s2``. Whether the read past the end is
caught depends on how the simulator resolves that bit, so an equivalence
proof would decide it better, and none was run.

The former time of C16 is the wall time of the row at light load (section
1.1), because the profiled run had not reached it. The other candidates
that were run are listed below. A test that survived a row is not its
check, and a run that reached the wall-clock limit under load decided
nothing.

.. table:: Candidates that were not taken

   ===== ================================ =========================================
   Row   Test                             Outcome
   ===== ================================ =========================================
   C16   ``top_ax_sched_abort``           Survived
   C16   ``top_ax_isolation_abort``       Survived
   C16   ``top_ax_abort_combiner``        Survived
   C16   ``top_ax_kill_header_cycle``     Wall-clock limit after 72 s of processor
                                          time, still running
   C16   ``top_rx_sched_isolation``       Wall-clock limit after 75 s of processor
                                          time, still running
   C20   ``top_ax_sched_partition``       Survived
   C21   ``top_ax_submit_refusals``       Survived
   C21   ``top_ax_snapshot_length``       Reported the fault in its first jobs,
                                          then waited and had not ended after
                                          393 s of processor time
   C23   ``top_ax_sched_abort``           Survived
   ===== ================================ =========================================

C21 stays with ``top_ax_sched_mix``, which runs to its record watchdog
under the fault. In the loaded profile the row reached the 600 s
wall-clock limit of its test after 240 s of processor time, which fails
``make mutants``. ``top_ax_snapshot_length`` reports the fault within its
first jobs but then also waits for its watchdog. Every other simulation row
was killed within 90 s of processor time in the profile and was not
examined. The receiver rows C02, O19 and O21 and the equivalence rows had
not run in the profile when these checks were chosen.

7. Formal Proofs
================

SymbiYosys proves the properties that simulation misses most easily, on
small configurations. Each task of a ``formal/*.sby`` file is one proof
named ``formal_SBY_TASK`` in ``dv/formal/tests.mk``, and ``make formal``
runs them all in parallel. A counterexample, a time-out, an undecided
result or a tool error fails the proof. A proof that is known to fail is
added to ``FORMAL_KNOWN_FAILING`` and still runs.

7.1 Harnesses
-------------

Each proof reads the RTL of one unit through ``read_slang`` with a small
harness ``formal/sbk_*_formal.sv``. The harness drives the unit's ports
from free inputs, constrains them to the unit's contract with immediate
assumptions, keeps reference counts or a reference queue, and states the
properties as immediate assertions. Harnesses reach into the unit only
where a property or an invariant names internal state.

The FIFO proof assumes one reset of both domains at power-on. The AXI
proofs start after the read drain and use an in-order slave with request
counts from 1 to 4,095.

The job engine proofs take the engine alone, with an environment that
takes offered commands at any later cycle, reports live work in order once
and drops killed work at the grant. Jobs have at least one bin, as the
descriptor check ensures, and a preemption never comes in a cycle in which
the engine issues, because the scheduler preempts only a waiting slot and
issues only when no slot waits. Auxiliary invariants tie the range of live
bins, the noise pass and the command on offer to the engine's issue and
commit pointers, its failing bin, its drain flag and its staged and
requested kills. A kill that has not been granted cuts only bins at or
above the issue pointer or past a read error, so none of them commits
first. The stop count is bounded by the engine state. With these
invariants k-induction closes at depth 4 for all four tasks.

The ring proofs take the whole ``sbk_regs`` of each build with the
register port, the scheduler's answers and the write response channel
free, so software may write any register in any cycle, RING_TAIL, RING_SIZE
and RING_BASE included. The record port holds a record until it is taken,
and each context's records come in job order, which
``formal_sched_queue_order`` proves for the scheduler. The ring RAM is
replaced by a stand-in without contents, because the proofs look at its
addresses, enables and staged words only. The AXI slave answers a burst
once, after its address and its last beat, and the writer's quiet period
after reset is a cut point. The harness counts each context's records taken
off the port and written, and keeps the entry, base and progress of the
write in flight. Invariants tie these to the park flags, the writer's state
and the staged word, so k-induction closes at depth 4.

The slot proof takes ``sbk_ingest_rx`` with the front end on the core
clock. The link state, the FIFO's empty flag and the slot word count are
cut points, so samples arrive, slots fill and the link drops in any cycle.
A capture command is held until its answer. An invariant ties the slots
still capturing to the one capture in progress.

The queue proofs take the whole scheduler at the layout size with four
contexts of four entries. The job engines' outputs are cut points, held to
the engine contract: an engine is idle until begun and again after its end
grant, keeps the job number it was begun with, asks to end only after its
start and holds the request until the grant. The descriptor RAM is replaced
by a stand-in without contents. The harness numbers each context's jobs in
acceptance order and keeps the code sets and slots that each accepted job
names. In the owner proof the sets and slots named by the descriptor check
are cut points as well, so a job may name any of them. Auxiliary invariants
tie the queue pointers, the entry flags and job numbers, the record in
flight and the begin sequence to these counts, and the busy sets are
compared per context before they are merged. With them k-induction closes
at depth 4.

The kill filter proofs take ``sbk_peak_filter`` alone with a model of one
context's slots. The model stamps numbers at most ``SLOTS_IN_FLIGHT``
ahead of the last result, gives a preempted number back, sends results in
issue order from stamped numbers, and marks a number dead when a kill cuts
it or a discard comes before it. Kills cut from any stamped number of the
job to the newest one, or nothing, or the whole job. The scheduler sees a
discard one cycle after the filter, so in the first cycle of the
discard's fence the model may still stamp a number, which is dead, or give
the newest number back. It stamps nothing in the cycle of the context's own
kill pulse, because the scheduler's job engine drains from the cause of a
kill until the cycle after its pulse. This is an assumption of the proof
that no assertion checks in simulation. Invariants tie the filter's map,
fence and pending kill of the watched context to the model, so the
induction closes at depth 8, both for one context alone and for the
watched context beside three others that take any traffic. The cover task
reaches a stamp and a preemption in the first cycle of a fence, and a
result of the number stamped then that the kill's range drops after the
fence has come down. That the peak unit passes a result on to its lists,
sums and records only when the filter lets it through is asserted in
``sbk_peak_checker`` in every test, together with the same rule on
unwrapped numbers and the slot window. ``sbk_sched_checker`` asserts the
stamping window.

7.2 Proofs
----------

Every proof, its engine and its result are listed in the following table.
A proof is unbounded when it holds from every reachable state. A bounded
proof holds for the stated number of cycles from reset. The run times are
the wall-clock times that ``make formal`` reported for each proof on the
8-core machine while other jobs kept it at a load average of 50 to 80, so on
an idle machine they are shorter. Every proof script gives its engine
540 s, but for the kill filter's 1,800 s, and make stops any proof after
600 s. The whole target took 13.8 minutes there, and three proofs reached
their limit (``formal_async_fifo_order``, ``formal_ingest_ax_order`` and
``formal_sched_queue_owner``). Run again three at a time they passed, and
their times below are from that run. The two ring cover tasks were
shortened after the full run, and their times are from a run of the two
together. The three kill filter tasks were changed after the full run, and
their times are from ``make test-formal_peak_filter_prove``,
``test-formal_peak_filter_contexts`` and ``test-formal_peak_filter_reach``
run together at a load average of about 30.

.. table:: Formal proofs

   =========================== ============================================ ============ =================== ======
   Test                        Property                                     Engine       Result              Time
   =========================== ============================================ ============ =================== ======
   formal_async_fifo_order     Sample FIFO at depth 4 with both clocks      abc pdr      Unbounded           311 s
                               free: level at most the depth, no push when
                               full, no pop when empty, samples leave in
                               push order
   formal_async_fifo_progress  A stored sample is visible within 3 core     abc pdr      Unbounded           77 s
                               edges, and freed room within 3 front-end
                               edges
   formal_async_fifo_gray      Each Gray pointer changes at most one bit    abc pdr      Unbounded           21 s
                               per edge of its clock
   formal_peak_insert_sorted   The insertion keeps the peak list sorted     bitwuzla     Complete, one       87 s
                                                                                         combinational step
   formal_peak_insert_apart    No entry of the new list neighbours the      bitwuzla     Complete            20 s
                               inserted candidate
   formal_peak_insert_route    Every entry is routed from one source, once  bitwuzla     Complete            54 s
   formal_peak_insert_content  Only weaker neighbours are removed, and the  bitwuzla     Complete            34 s
                               list keeps the strongest results
   formal_ingest_ax_slots      At most 16 landing slots are held, bursts in yices,       Unbounded           19 s
                               flight match the AXI slave, and a slot is    k-induction
                               freed only after it has landed               depth 8
   formal_ingest_ax_order      Every landing and delivered beat belongs to  abc bmc3     Bounded, 28 cycles  229 s
                               the request that issued its burst
   formal_ingest_ax_reach      Cover: a second request delivers, a killed   yices        All 4 reached       29 s
                               request is popped, 8 slots held, an error                 within 28 cycles
                               beat lands
   formal_sched_job_end        A job engine ends its job with no kill       bitwuzla,    Unbounded           172 s
                               pending, no command on offer and no work     k-induction
                               alive at or above its failing bin            depth 4
   formal_sched_job_issue      A slot is offered only with no kill pending  bitwuzla,    Unbounded           161 s
                               and within the job's bins, never in the      k-induction
                               cycle of the engine's own kill pulse, and    depth 4
                               the last-bin flag names the last bin
   formal_sched_job_commit     Bins commit after the noise pass, in index   bitwuzla,    Unbounded           154 s
                               order and once each, and the record's fail   k-induction
                               bin is the number of bins committed          depth 4
   formal_sched_job_progress   An abort, a timeout or a noise-pass read     bitwuzla,    Unbounded           170 s
                               error raises the end request within 8 of the k-induction
                               engine's own cycles                          depth 4
   formal_sched_queue_order    Each context's records name its accepted     bitwuzla,    Unbounded           432 s
                               jobs in acceptance order, once each, one     k-induction
                               record in flight per context, and a job      depth 4
                               begins only on an idle engine
   formal_sched_queue_depth    A context holds at most 4 entries, and the   bitwuzla,    Unbounded           488 s
                               reported count is accepted minus freed       k-induction
                                                                            depth 4
   formal_sched_queue_owner    The busy code sets and slots are exactly     bitwuzla,    Unbounded           353 s
                               those named by accepted jobs whose records   k-induction
                               are not yet freed                            depth 4
   formal_sched_queue_flush    A flushed record names a job of its own      bitwuzla,    Unbounded           507 s
                               context accepted before that context's last  k-induction
                               abort                                        depth 4
   formal_ingest_rx_owner      A held snapshot slot keeps its owner, a      bitwuzla,    Unbounded           2 s
                               free slot is taken only by an accepted       k-induction
                               capture that names it, a held slot is freed  depth 4
                               only by its owner's release that names it,
                               by its owner's release of another capturing
                               slot of the same capture, or by the end of
                               the link while it is capturing, such a
                               release ends the capture, the joined bit
                               implies two held slots of one owner, and a
                               capture starts only while the link is open
   formal_ingest_rx_reach      Cover: a joined capture fills both slots, a  bitwuzla     All 6 reached       5 s
                               release ends a capture, a capture is                      within 24 cycles
                               refused during another, a valid slot is
                               released, a release of slot 1 ends a joined
                               capture while slot 0 fills, a valid slot is
                               released while another context captures
   formal_regs_ring_rx_order   On-chip rings: each context's records reach  bitwuzla,    Unbounded           69 s
                               its ring in job order, and every record      k-induction
                               taken off the port is written or parked,     depth 4
                               once
   formal_regs_ring_rx_entry   On-chip rings: a write starts only on a free bitwuzla,    Unbounded           84 s
                               entry, the one the head names, writes each   k-induction
                               of its 32 words once and in order, and the   depth 4
                               head moves by one per written record
   formal_regs_ring_ax_order   As ``rx_order`` for the AXI ring writer      bitwuzla,    Unbounded           89 s
                                                                            k-induction
                                                                            depth 4
   formal_regs_ring_ax_entry   AXI ring writer: a write starts only on a    bitwuzla,    Unbounded           99 s
                               free entry, sends one burst at the entry's   k-induction
                               address with 8 beats and the last flag on    depth 4
                               the eighth, ends only after its response,
                               and the head moves by one per written record
   formal_regs_ring_rx_reach   Cover: a parked record is written, and a     bitwuzla     All 2 reached       219 s
                               ring read holds a staged word                             within 42 cycles
   formal_regs_ring_ax_reach   Cover: a parked record is written, a second  bitwuzla     All 4 reached       161 s
                               record of a context is written, a write                   within 30 cycles
                               fails, and the data ends before the address
   formal_peak_filter_prove    The peak unit's kill filter drops a result   bitwuzla,    Unbounded           98 s
                               of one context exactly when a kill has cut   k-induction
                               its slot or a discard came before it, for    depth 8
                               any kills, discards, preemptions, job
                               starts and number wraps, with stamps and
                               preemptions in the first cycle of a fence
   formal_peak_filter_contexts The same with the other three contexts       bitwuzla,    Unbounded           106 s
                               taking any traffic                           k-induction
                                                                            depth 8
   formal_peak_filter_reach    Cover: a stamp and a preemption in the       bitwuzla     All 3 reached       16 s
                               first cycle of a fence, and a result of                   within 7 cycles
                               that stamp dropped by the kill's range
   =========================== ============================================ ============ =================== ======

The progress bound counts the cycles in which the stopped engine itself
holds its end back. Cycles that wait for a kill grant, which the
scheduler gives one context at a time, and cycles in which the context's
command waits for the sequencer are not counted, because both depend on
other units. The other contexts are untouched by an abort in the sense of
``formal_sched_queue_flush``: an abort flushes only its own context's
waiting entries.

7.3 Bounded proofs
------------------

The task ``apart_list`` of ``formal/peak_insert.sby`` checks every pair of
the new peak list directly. It is not run by ``make formal``, because it did
not finish in 300 s. The tasks ``apart`` and ``route`` together with the
well-formed input list cover the same property.

The beat order proof stays bounded at 28 cycles. Induction needs the
reader's sample accounting, because a request is popped once its data is
done, which is safe only while no later slot of that request is held. The
invariants were written: held slots name live requests in issue order,
each slot keeps the number of its request, and a live request that is not
killed holds exactly the slots that its remaining samples need, counting
the bursts still to issue. With them neither bitwuzla nor yices finished
the induction step in 540 s at depths 1 to 4, and property-directed
reachability proved 4 of its outputs and timed out on the rest, all on the
loaded machine, so the invariants are not part of the harness. The cover
task ``formal_ingest_ax_reach`` shows that 28 cycles reach a delivered beat
of a second request, 8 held slots, a killed request and an error beat.

7.4 Assertions in simulation
----------------------------

Every proved property is also a concurrent assertion in the bound checker
of its unit, so the top-level tests check it on full-size jobs. The
checkers and the properties that they carry are listed below.

.. table:: Proved properties in the bound checkers

   ============================== =================================================
   Checker                        Assertions
   ============================== =================================================
   ``sbk_async_fifo_checker``     FIFO level, order and Gray steps
   ``sbk_peak_list_checker``      Sorted, apart and bounded peak list
   ``sbk_ingest_checker``         Slots held and landed (``assert_slots_held``),
                                  beat order on landing and delivery
                                  (``assert_land_order``, ``assert_read_order``),
                                  one owner per held snapshot slot
                                  (``assert_slot_owner``), slots taken only by an
                                  accepted capture and freed only by their
                                  owner's release that names them or ends their
                                  capture (``assert_slot_taken``,
                                  ``assert_slot_freed``,
                                  ``assert_release_named``,
                                  ``assert_release_ends_capture``), capturing
                                  slots only those of the capture in progress
                                  (``assert_capture_slot``,
                                  ``assert_one_capture``), captures accepted only
                                  while the link is open (``assert_start_open``),
                                  the joined bit only over two held slots
                                  (``assert_joined_held``)
   ``sbk_sched_job_checker``      Commit order, one noise commit, record counts
                                  and the stop bound of 8 engine cycles
   ``sbk_sched_checker``          Queue depth and count, record order, named code
                                  sets and slots busy exactly while queued
                                  (``assert_named_busy``), flushes of a
                                  context's own jobs only (``assert_flush_own``)
   ``sbk_regs_checker``           No code write or slot release on a set or slot
                                  that a queued job names, no capture into a slot
                                  outside its context's partition
                                  (``assert_capture_partition``), each record entering
                                  its ring once and in job order
                                  (``assert_ring_order``), every record taken off
                                  the port written or parked (``assert_record_kept``),
                                  a write only to a free entry
                                  (``assert_start_room``), each word of an on-chip
                                  entry written once and in order
                                  (``assert_ring_words``, ``assert_ring_words_done``),
                                  one burst at the entry's address
                                  (``assert_aw_in_ring``, ``assert_burst_per_record``),
                                  and the head moving by one per written record
                                  (``assert_head_step``)
   ============================== =================================================

8. Coverage
===========

``make coverage`` runs every simulation test of ``make test`` again under
Verilator with line, branch and cover-point coverage, merges the runs with
``verilator_coverage`` and takes the figures of ``rtl/`` from the lcov
summary of the merged data. Its targets are listed below.

.. table:: Coverage targets

   ============================ ===========
   Figure                       Target
   ============================ ===========
   Lines of ``rtl/``            90 %
   Branches of ``rtl/``         90 %
   Cover points of ``u_cover``  every one hit, or listed as a known miss
   ============================ ===========

The target also fails on a run that does not pass, on a missing coverage
file or summary line, and on an exclusion that matches nothing.

8.1 Builds and Runs
-------------------

``sim_test`` records the arguments of every test, so a new test gets its
coverage run without a line of its own. The runs share one model per file
list and size, built with the union of their C++ sources and of the
defines that only add code (``SBK_REG_HEADER``). A test with any other
define gets a model of its own. The top-level models also contain
``dv/coverage/sbk_cover.sv``, bound into the top. The models and the runs
share ``nproc`` slots of one make, the receiver model first, then the
offload model and the unit models. A run starts as soon as its model is
built, with the test's own seed and plusargs, so the runs of a unit model
go while a top-level model still compiles.

A model is compiled with ``OPT_FAST=-O1``, ``OPT_SLOW=-O0`` and
``OPT_GLOBAL=-O1``, with its output split at 4,000 statements and gathered
into ``nproc`` files. Every file loads the model's precompiled header, so
gathering matters more than splitting. The builds and runs of an earlier
scheme, with two models built at a time on four compile jobs each, are
listed below. The machine was shared with other work throughout, at the
load averages given, so CPU time is the better guide.

.. table:: Coverage build and run times

   ======================================= ================ ============== ============
   Step                                    Wall             CPU            Load average
   ======================================= ================ ============== ============
   Offload top model, 4 output files,      371 s            317 s          26 to 69
   4 jobs, link failed at the end
   Offload top model, 8 output files,      1,084 s          317 s          88 to 67
   4 jobs
   Receiver top model, 8 output files,     1,724 s          316 s          100 to 106
   4 jobs, beside other builds
   Both top models, 300 ungrouped          stopped after    not measured   85 to 110
   files, 4 jobs each                      52 min at 231
                                           files
   Five unit models, 4 output files,       2,540 s          388 s          82 to 109
   2 jobs each, two at once
   17 combiner runs, 3 at once             533 s            162 s          100
   9 FFT runs, 3 at once                   156 s            30 s           97 to 110
   Top-level runs, each                    110 to 1,200 s   7 to 105 s     90 to 130
   ======================================= ================ ============== ============

On a clean clone with little other work the 148 runs took 12,633 s in
all, so the target needs at least 26 minutes of 8 cores for its runs
alone. Optimisation levels are compared in section 1.1.

``make ci`` on a machine with fewer cores than ``COV_CI_FULL_CORES`` (6)
runs only the top-level runs named in ``COV_CI_TOP_RUNS`` and the unit runs
of the models named in ``COV_CI_UNIT_BUILDS``, all set in
``dv/coverage/coverage.mk``. The one unit model on that list,
``tb_comb_full-layout``, holds the only runs that hit
``cover_read_held``. The other unit models took 862 s of processor time to
compile for about 270 s of runs in the two-core run of section 1.1, and
hit no cover point. It names the
runs that it leaves out, and the reason, at its start and again before the
coverage summary. The report then merges only the runs that were made and
checks them against the same targets, so the run fails when the lines or
branches of ``rtl/`` fall below 90 % or a cover point is not hit. A model
none of whose runs is made is not built. ``make coverage`` always runs
every run and stays the release figure of section 8.4.

The 28 top-level runs of the list were chosen by processor time among the
runs that reach the cover points. Their data, merged by ``make
coverage-report`` with the 38 unit testbench runs of the same revision,
gave the figures in the following table. The top-level runs were made on
the same models outside ``make ci``, at a load average of about 50, where
they took 1,266 s of processor time. ``top_rx_joined_capture`` was tried
for the list and left out, because it had used 439 s without ending and
the figures met every target without it. ``make ci`` has not yet been run
on a machine of fewer than six cores.

.. table:: Coverage of the small-machine runs

   =============================== ================== ===========
   Figure                          Measured           Target
   =============================== ================== ===========
   Lines of ``rtl/``               98.7 % (4,247 of   90 %
                                   4,305)
   Branches of ``rtl/``            95.4 % (13,140 of  90 %
                                   13,767)
   Cover points                    40 of 40 hit       every one
   =============================== ================== ===========

8.2 Exclusions
--------------

Every exclusion stands in ``dv/coverage/exclusions.txt`` with its reason.
A generated file is removed from the figures with ``lcov --remove``, and
lcov fails on a pattern that matches no file. Code that is unreachable by
design sits between ``coverage_off`` and ``coverage_on`` pragmas with the
reason beside them, and the report fails on an RTL file with pragmas that
the list does not name. A cover point that no per-landing test reaches is
listed as a known miss with its reason.

8.3 Cover Points
----------------

The cover points of the test plan are cover properties in ``sbk_cover``,
and their counts are read from the merged data with ``verilator_coverage
--report hier``. They are listed below.

.. table:: Cover points of the test plan

   ================================== ==============================================================
   Cover point                        Hit when
   ================================== ==============================================================
   cover_dual_k_min, _k_max           Dual-mode bin header at ``K = 1``, and at ``K = min(N_d, 10)``
   cover_pilot_k_min, _k_max          Pilot-mode bin header at ``K = 1``, and at ``K = 20``
   cover_data_k_min, _k_max           Data-mode bin header at ``K = 1``, and at ``K = min(N_d, 20)``
   cover_exhaustive_k_min, _k_max     Exhaustive-mode bin header at ``K = 1``, and at ``K = 10``
   cover_full_k_min, _k_max           Full-code-space bin header at ``K = 1``, and at ``K = 2``
                                      with ``B = 20``
   cover_window_wrap                  Bin header whose window ``w0 + W`` passes the code period
   cover_secondary_boundary_dual      Dual-mode phase result whose winning alignment crosses a data
                                      secondary-code boundary (combination bits 16 and 17 differ)
   cover_secondary_boundary_data      Data-mode phase result won by the ``D1(d) - D2(d)`` hypothesis
   cover_code_slip                    Block command whose rate puts the block at least one input
                                      sample from its place at zero code Doppler
   cover_exponent_overflow            Bin end with the overflow flag
   cover_overflow_retry               Discarded bin issued again under its tag with the safe schedule
   cover_abort_while_filling          Abort taken for the context whose final plane is being written
   cover_interlock_write_held         Window write of a windowed bin held by the interlock
   cover_full_header_held             Full-code-space header held until ``read_all``, after a
                                      header of its own job
   cover_full_header_held_new_job     Full-code-space header held until ``read_all`` as the first
                                      header of its job
   cover_kill_in_queue                Bin kill whose named work has reached the sequencer only
   cover_kill_in_transform            Bin kill whose named work is in the wipe unit or the FFT
   cover_kill_in_combiner             Bin kill whose named bin is open in the combiner
   cover_kill_filter_only             Kill of bin 255, which names no work
   cover_kill_whole_job               Whole-job kill
   cover_priority_preemption          Slot of a priority context right after a bin-255 kill of
                                      another context
   cover_ring_full                    A result ring is full
   cover_ring_wrap                    Ring write at entry 0 after the head has gone round
   cover_ring_park                    A record is parked
   cover_core_reset_mid_job           Core reset asserted while the sequencer is busy
   cover_access_after_core_reset      PSEL in the first cycle after the core reset
   cover_core_reset_mid_capture       Core reset asserted during a capture (receiver build)
   cover_fe_reset_mid_capture         Front-end reset asserted during a capture (receiver build)
   cover_capture_after_link           Capture command in the first linked cycle (receiver build)
   cover_capture_refused_mid_capture  Capture command refused while a slot is capturing (receiver
                                      build)
   ================================== ==============================================================

Verilator checks neither ``or``, ``within`` nor ``[->N]`` in properties, so
every point is a single-cycle condition on registered history.

8.4 Results
-----------

The coverage figures of the last CI run are given below.

.. table:: Coverage figures

   =============================== ================== ===========
   Figure                          Measured           Target
   =============================== ================== ===========
   Lines of ``rtl/``               99.3 % (4,304 of   90 %
                                   4,334)
   Branches of ``rtl/``            96.3 % (13,296 of  90 %
                                   13,802)
   Cover points                    40 of 40 hit       every one
   =============================== ================== ===========

The figures above were measured by ``.ci/run`` (``make ci``) in a clean
clone of revision ``2a93c14``, whose RTL and tests are those of this
revision, over 187 runs on eight cores. Four runs fail under Verilator,
and they are listed in ``dv/coverage/exclusions.txt``. Two are the
known-failing tests of the simulator of record,
``top_ax_priority_queued_start`` and ``top_ax_priority_overlap``. The
other two pass in the simulator of record. ``top_ax_priority_blocked_oldest``
starts one round late under Verilator's random stream (design review
R8-1), and ``top_ax_hang_random_s21`` requires a round in which the
starting job reads during the fill of a killed frame, which its seed gives
only under the random stream of the simulator of record.
A run also fails when its log holds a checker ``$error``, because an error
under the error limit leaves Verilator's exit status at 0. The runs that
failed earlier under Verilator and passed in the simulator of record were
analysed. ``top_ax_kill_offsets_far`` met a race in the sequencer checker,
whose two blocks updated and read one queue in the same cycle.
``top_ax_priority`` met design review finding R6-1 and
``top_ax_sched_priority`` a slot estimate that left out the replica
transform. ``top_ax_exhaustive`` and ``top_rx_rewrite_while_queued_s101``
missed their signal by noise at a level 2.7 dB below the intended one
(``dv/tb/README.rst`` section 5).


9. Netlist Simulation
=====================

The synthesized netlist of each build at the layout size (``make
pnr-synth-top-BUILD``) is simulated by the top-level testbench, compiled
from ``dv/netlist/tb_netlist.f`` with the ASAP7 cell models without timing
and the project's macro models. The netlist keeps the top-level ports and
none of the buses between units, so the file list binds no monitor and the
run is started with ``+SBK_NETLIST``. The AXI memory then serves every
burst by its address, the link state of the front end is read from
SLOT_STATUS, and every record is compared with the model in all 32 words.

``sbk_netlist_checker`` is bound to the top of the netlist. PREADY and, in
the offload build, ARVALID, RREADY, AWVALID, WVALID and BREADY must be 0 at
every core edge of a reset after its first, because the reset has then
acted on them. From the end of the first reset on, these outputs, irq and
PSLVERR must be known at every core edge. A netlist test fails when the
checker has seen no cycle after reset.

9.1 Tests
---------

Two tests run on each netlist, as listed below.

.. table:: Netlist tests

   ============== ============================================================
   Test           Checks
   ============== ============================================================
   netlist_reset  Reset from X, ID and BUILD, VERSION read-only, STATUS 0,
                  CONTROL at its reset value, IRQ_ENABLE as the bring-up
                  wrote it, then 32 idle cycles
   netlist_job    The same registers, then one pilot job on the L5 pilot code
                  with K = 2, one bin and W = 64. The pilot and noise code
                  sets are loaded over APB, the snapshot is served by the AXI
                  memory (offload) or captured into slot 0 from the front end
                  (receiver), and the record is read from the ring and
                  compared with the model. The injected phase, bin and
                  combination must be the strongest peak
   ============== ============================================================

On the RTL the job test takes 14,150 core cycles in the offload build, with 11,000 from
submission to record. The receiver build needs 842,000, because a capture
fills the whole slot of 28,160 samples at the front-end rate of one sample
every 29.3 core cycles, which takes 828,000. The same test runs on the RTL
in the per-landing target, with the monitors in place
(``top_ax_netlist_job`` and ``top_rx_netlist_job``).

9.2 Running
-----------

The netlist tests run outside CI, after ``make pnr-synth-top-ax`` and
``make pnr-synth-top-rx``, with the targets below. Each writes its log to
``build/pnr/sim-TEST-BUILD/sim.log``, which ends with the mode and the wall
time of the run.

.. table:: Netlist simulation targets

   ======================= ===================================================
   Target                  Action
   ======================= ===================================================
   ``pnr-sim``             Both tests on both netlists
   ``pnr-sim-BUILD``       Both tests on the netlist of one build
   ``pnr-sim-reset-BUILD`` netlist_reset, four states from X
   ``pnr-sim-job-BUILD``   netlist_job, in the mode that ``NETLIST_JOB_STATES``
                           gives for the build
   ======================= ===================================================

9.3 Results
-----------

The results below were measured with seed 65 on the RTL and constraints
of this revision (``020fe3f``), by ``make pnr-netlist``, which
synthesized both builds and ran the four tests one at a time, on the
8-core machine beside layouts and a CI run. A test's core cycles run
from time zero to the end of the test.

.. table:: Netlist test results

   ======================= ======== ========== ================ ===============
   Target                  Mode     Result     Core cycles      Wall s
   ======================= ======== ========== ================ ===============
   ``pnr-sim-reset-ax``    Four     Pass       217              6
   ``pnr-sim-reset-rx``    Four     Pass       490              16
   ``pnr-sim-job-ax``      Four     Pass, the  14,152           65
                                    record
                                    equal to
                                    the model
   ``pnr-sim-job-rx``      Compiled Pass, the  842,094          3,016
                                    record
                                    equal to
                                    the model
   ======================= ======== ========== ================ ===============

In both job runs the injected phase, bin and combination were recovered.
The receiver job's wall time includes the build of its compiled model.

Both checks fail as they should on altered copies of the offload netlist,
which were run on an earlier revision. With two mantissa bits of the
statistic swapped at the input of ``u_peak``, the job's record differs
from the model in four peak statistics. With the reset input of ``u_regs``
tied high, the checker reports PREADY, AWVALID and WVALID unknown in reset.

A four-state run of the offload netlist simulated about 200 core cycles
per second of wall time, and the compiled run of the receiver netlist
about 480 per second of processor time. The receiver job therefore takes
about twice the aim of 15 minutes a build, and a four-state run of it
would take more than an hour at the offload rate.
