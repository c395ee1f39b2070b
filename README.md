# Springbok-ACQ

Springbok-ACQ is a snapshot acquisition engine for tiered-code GNSS signals
of the L5 and E5a class, written in SystemVerilog for ASAP7 at a 600 MHz
core clock. It searches a stored snapshot with a 32,768-point FFT code
search, combines up to ten primary-code periods of the data and pilot
correlations coherently under every symbol hypothesis, and keeps the eight
strongest peaks of each job. Four contexts submit jobs over APB and share
one datapath.

## Block Diagram

```
   receiver build                          offload build
   front end -> async FIFO, 2 slots        AXI4 read master <- memory
                     |                            |
                     +------------+---------------+
                                  v
                             sbk_ingest   snapshot samples, 8 a cycle
                                  |
                                  v
                             sbk_wipe     Farrow resampler, carrier NCO,
                                  |       overlapping 2 N_P blocks
                                  v
   sbk_sched --slot commands-> sbk_xmul <------------+
     ^   ^                        |  |  frames       | transforms
     |   |                        |  +--> sbk_fft ---+
     |   |                        | correlation planes
     |   |                        v
     |   |                    sbk_comb    five combiner modes, best
     |   |                        |       statistic per phase
     |   |                        v
     |   +---bin outcome----- sbk_peak    threshold, top 8 peaks, record
     |                            | records
     | setup, abort,              v
     +-- ring room ---------- sbk_regs    APB4 registers, interrupts,
                                          result rings (on chip, or
                                          AXI4 writes in the offload build)
```

## Builds

| Build    | Top          | File list      | Snapshot source              |
|----------|--------------|----------------|------------------------------|
| Receiver | `sbk_top_rx` | `rtl/sbk_rx.f` | 4-bit I/Q from the front end |
| Offload  | `sbk_top_ax` | `rtl/sbk_ax.f` | 128-bit AXI4 reads           |

The full size has N = 32,768 and windows of up to 2,048 phases. Defining
`SBK_LAYOUT_SIZE` selects N = 4,096 and windows of up to 256 phases.

## Features

The following work in this release and are checked by the tests named in
`doc/design_review.rst` and `doc/verification.rst`.

- Receiver build: front-end capture through an asynchronous FIFO with a
  reset request and acknowledge crossing, two 11 ms snapshot slots owned by
  the capturing context, and a joined 22 ms snapshot. One capture runs at
  a time, into slots of the context's partition, and a release that names
  a slot still capturing ends that capture.
- Offload build: AXI4 reads of 16-beat bursts, 16 in flight, with a read
  error reported against the failing bin and a read drain after a core
  reset.
- Cubic Farrow resampling to 16,384 samples a period, with the bin's code
  Doppler in the rate word, and a 32-bit carrier NCO per bin.
- One 4-lane radix-2^2 FFT, forward and inverse, 18-bit block floating
  point with nominal and safe schedules and a per-frame overflow flag.
- Noise pass against a code that is not broadcast, replica transforms of
  the channels a mode uses, conjugate products with pilot rotation, and the
  code-phase window.
- Combiner modes, each bit-exact against the transaction model:
  - dual, 2H(N_d + K - 1) hypotheses (76 for L5 at K = 10);
  - pilot, with the subtract-one rewrite (180 accesses per phase for the
    L5 pilot code at K = 20) on 20- and 100-chip codes up to K = 20;
  - data, N_d + K - 1 hypotheses with both signs of the bit transition, on
    4-, 10- and 20-chip codes;
  - exhaustive, all 2^(K-1) sign patterns up to K = 10 by a fast
    Walsh-Hadamard transform split into two partial tables;
  - full code space, every phase of N_P, K = 1 on one or both channels or
    K = 2 on one, non-coherent sums of up to 20 blocks with a running
    exponent per bin.
- Threshold from the noise mean, top 8 peaks with neighbour exclusion,
  commit or discard of each bin, one retry of an overflowed bin with the
  safe schedule, and bins committed in index order.
- Four contexts with descriptor queues of four jobs, weights, a priority
  bit, partitions of code sets, snapshot slots and the AXI window, and a
  timeout. Slots are shared by strict priority and deficit round robin, a
  priority job preempts a speculative bin, and abort, flush, timeout and
  read errors end one context's job only. While the turn's holder waits at
  a job boundary, a context of weight 1 may take its next turn early.
- Slots numbered per context, carried in every tag. A kill names the
  numbers it cuts, so the peak unit drops every late result of killed work
  and keeps every live one, whatever the order and spacing of the kills.
- APB4 register map with identification, global control and status,
  per-context setup, submission with its status, abort, and per-context
  counters of records, slots, committed bins, hypotheses and accesses.
- One result ring per context: up to 8 on-chip entries of 128 bytes read
  over APB in the receiver build, or entries in memory written as one
  8-beat AXI4 burst per record in the offload build. A full ring or a
  failed ring write stops only its own context, and a record that finds
  its ring full is parked until software frees an entry.
- One level interrupt per context with write-one-to-clear status, enables
  and a master enable.
- C register header `sw/sbk_regs.h`, checked against the RTL by the
  `reg_header` tests.

The registers, descriptor, record and rings are specified in
`doc/interface.rst`, the arithmetic in `doc/datapath.rst` and the unit
contracts in `doc/units.rst`.

## Measured Results

Each figure names the make target that measured it. The `make acceptance`
figures come from one `make acceptance` on revision `83b8a0f`, whose tests
are those of this revision and whose RTL differs only in the grouping of
the slots and trial lanes of combiner stage 2; `make acceptance` has not
been run since that change. Each such test can be run alone
(`make SBK_ACCEPTANCE=1 test-NAME`). The `make synth` figures were
measured on revision `020fe3f`, whose RTL is that of this revision, with
the resets timed. The layouts of the combiner's lanes, slots, groups and
stages, their proofs and the netlist tests were measured on `020fe3f`,
whose RTL and layout settings are those of this revision. The other
layouts and their proofs were not run again after the grouping of stage
2, which leaves their RTL as it was. The figures of `make test`, `make
formal`, `make coverage` and `make mutants` come from one eight-core
`.ci/run` on revision `2a93c14`, whose RTL and tests are those of this
revision, and the two-core CI time from one on `83b8a0f`, before the
grouping of stage 2.

| Figure | Measured by | Result | Target |
|--------|-------------|--------|--------|
| Per-landing tests | `make test` | 195 passed, 0 failed, 2 known issues (`top_ax_priority_queued_start`, `top_ax_priority_overlap`) | all pass |
| Steady-state bin interval, offload, full size, dual L5, K = 10, W = 2,048, AXI latency up to 600 cycles | `make acceptance` (`top_ax_bin_interval`) | 245,850 cycles | 280,000 cycles |
| Bin interval, offload, full size, dual E5a (20-chip data, 100-chip pilot), K = 10, W = 2,048, AXI latency up to 600 cycles | `make acceptance` (`top_ax_bin_interval_e5a_dual`) | 262,196 cycles, of which 16,346 the combiner's hold (16,384 calculated) | none stated |
| Bin interval, the same for pilot E5a, K = 20 | `make acceptance` (`top_ax_bin_interval_e5a_pilot`) | 344,143 cycles, of which 16,463 the combiner's hold (16,384 calculated) | none stated |
| Use-case-1 job, offload, full size, dual L5, K = 10, W = 2,048, 21 bins: record bit-exact, injected phase, bin and combination recovered | `make acceptance` (`top_ax_dual_full`) | pass, 5,233,206 cycles | pass |
| Bin interval at the layout size, K = 10 | `make test` (`top_ax_bin_interval_short`) | 30,810 cycles | none stated, checked against 35,000 cycles (the full-size target scaled by N) |
| Combiner cycles per phase, dual L5, K = 10 | `make test` (`comb_rate_s4`) | 10.00 | none stated, checked against 12 (the architecture's budget) |
| Combiner cycles per phase, exhaustive, K = 10 | `make test` (`comb_mode_rate_s23`) | 8.00 | none stated, checked against 12 |
| Hypotheses per phase, dual L5, K = 10 | `make test` (`comb_*`, `model_numpy`) | 76 | 76 |
| Accesses per phase, L5 pilot, K = 20 | `make test` (`model_numpy`, `comb_*`, `top_ax_l5_pilot_k20`) | 180 | 180 |
| Per-phase false-alarm rate on noise only, exhaustive, K = 6, T = 747/16 for P_fa = 10^-2, layout size, engine, records bit-exact | `make test` (`top_ax_false_alarm`) | 0.0101 (166 of 16,384 phases) | 0.005 to 0.02 |
| The same at full size, engine, records bit-exact | `make acceptance` (`top_ax_false_alarm_full`) | 0.0109 (712 of 65,536 phases) | 0.005 to 0.02 |
| The same at full size, model, 200 jobs | `make acceptance` (`stats_false_alarm`) | 0.01035, 95 % interval 0.0102 to 0.0105 | 0.005 to 0.02 |
| Detection statistic against double-precision NumPy on the same 4-bit samples, dual L5, K = 10, full size, 32 to 45 dB-Hz, 70 cells | `make acceptance` (`stats_statistic_error`) | largest difference 0.021 dB | 0.3 dB |
| Use case 4, cold start at 38 dB-Hz over the full code space, 21 bins of 500 Hz, K = 1, B = 20, both channels, full size, engine, records bit-exact | `make acceptance` (`top_ax_cold_start_engine`) | 4 of 4 found, 10,555,452 to 10,555,618 core cycles per trial | 95 % found |
| Use case 4, the same trials on the model over 100 seeds | `make acceptance` (`top_ax_cold_start_model`) | 100 of 100 found | 95 % found |
| Use case 3, four backlogged contexts at 4:2:1:1, slots per context in every 64-slot window | `make test` (`top_ax_share`, `top_ax_share_hold`, `top_ax_sched_shares`) | within one slot of the share | within one slot |
| Use case 3, the same with the weights 1:1:2:4 in context order | `make test` (`top_ax_share_rotated`) | within one slot of the share | within one slot |
| Use case 3, priority job's first slot after its submission, while another context's slot runs or during an early turn | `make test` (`top_ax_priority`, `top_ax_priority_offsets`, `top_ax_sched_priority`, `top_ax_priority_early_turn`) | within one slot | within one slot |
| Use case 3, the same when the priority job is submitted as its own context's last bin is taken | `make test` (`top_ax_priority_queued`, `top_ax_priority_queued_start`) | no other slot between, first slot 8,418 to 8,426 cycles after submission against 3,081-cycle bins | within one slot (missed, see Known Issues) |
| Use case 3, a second priority context's job submitted during the first one's speculative bin | `make test` (`top_ax_priority_two`, `top_ax_priority_last_kill`) | first slot 2,114 cycles after submission against 3,081-cycle bins | within one slot |
| Use case 3, three priority contexts submitting within one slot, the oldest begun job first | `make test` (`top_ax_priority_three`, `top_ax_priority_blocked_oldest`) | first start 1,054 to 2,114 cycles after the first submission, each later one at the next slot boundary after the start before it, in submission order | within one slot |
| Idle FFT cycles when a held priority boundary ends with a full ring | `make test` (`top_ax_priority_hold_idle`) | 1,250 to 1,255 per boundary | none stated |
| Priority kill of a speculative bin 0 to 200 cycles after a discard, with a second discard during the rerun, records bit-exact | `make test` (`top_ax_kill_offsets*`: 0 to 12 every cycle, 13 to 23 every second cycle, 32 to 200 every 16), `make acceptance` (`top_ax_kill_offsets_sweep_*`: every cycle) | pass | pass |
| Idle FFT cycles per job boundary, offload, layout size, 12-bin pilot jobs, K = 1 | `make test` (`top_ax_boundary_idle_one`), `make acceptance` (`top_ax_boundary_idle_four_full`) | 1,193 with one context, 732 with four at 4:2:1:1 (1,150 before early turns, `doc/verification.rst` section 5.3) | none stated |
| Control outputs known from the end of reset, design started from X in four states, a job to its record | `make test` (`top_ax_four_state`, `top_rx_four_state`) | pass | all known |
| Use case 3, other contexts' records under abort, timeout and read error | `make test` (`top_*_isolation_*`) | bit-identical to solo runs | bit-identical |
| Use case 3, aborts, timeouts and read errors of one or two contexts as another context's job starts, every record against the model | `make test` (`top_ax_hang_random*`, `top_ax_abort_pair_*`, `top_ax_abort_after_submit`, `top_ax_*_before_start`, `top_ax_starved_kill`, `top_ax_full_rate_kill`) | every record bit-exact, every job ended with a record | bit-exact, no hang |
| Mutants: one-line RTL faults, 30 across the datapath units and 8 in the scheduler and registers | `make mutants` | 31 killed, 5 proved equivalent (C22 among them), 2 waived | none survives, at most 2 waived |
| Formal proofs: sample FIFO, peak-list insertion, AXI reader slots, scheduler queue order, depth, named resources and flushes, job engine end, issue, commit order and stop bound, result rings of both builds (record order, each entry written once), receiver snapshot-slot owners, peak-unit kill filter of one and of four contexts (unbounded), with a cover task that reaches the first cycle of a fence; AXI beat order (bounded, 28 cycles) | `make formal` | 29 passed, 0 failed | all pass |
| Block signal-to-noise ratio at the layout size and 57 dB-Hz against the full size at 45 dB-Hz | `make test` (`stats_layout_snr`) | 13.8 dB against 13.9 dB | none stated, checked within 0.5 dB |
| Line and branch coverage of `rtl/`, and the test plan's cover points | `make coverage` | 99.3 % lines (4,304 of 4,334), 96.3 % branches (13,296 of 13,802), 40 of 40 cover points hit, 187 runs, of which only the four listed in `dv/coverage/exclusions.txt` fail (the two known issues, `top_ax_priority_blocked_oldest` and `top_ax_hang_random_s21`) | 90 % lines, 90 % branches, every point hit |
| `.ci/run` in a clean clone, two cores (`taskset -c 0,1 bash .ci/run`), with the coverage runs of a small machine | `.ci/run` | 54.3 minutes (3,259 s) on `83b8a0f` with the other six cores busy, 37.6 minutes on `c5b1494` with them idle after 17 minutes | half an hour |
| `.ci/run` in a clean clone with all eight cores, every coverage run | `.ci/run` | 40.4 minutes (2,423 s) on `2a93c14` beside a layout run, its jobs 17,985 s of processor time; 31.0 minutes (1,859 s) on `4592382` before the grouping of stage 2 | half an hour |
| Synthesis, full size, slow corner: setup slack by the layout estimate, and in the netlist before the sizing and repair of layout | `make synth` | receiver +166 ps and +66.3 ps, offload +142 ps and +47.4 ps, no failing endpoint; see `doc/implementation.rst` section 4 | 600 MHz |
| Reset paths in the same netlists, slow corner | `make synth` | core_rst_n +126.8 ps (receiver) and +134.3 ps (offload), fe_rst_n +33,608.8 ps | 600 MHz |
| Hold at the fast corner on the same netlists, ideal clocks, before layout | `make synth` | +11.7 ps into flip-flops, +98.1 ps (receiver) and +61.7 ps (offload) from the reset inputs; -19.6 ps (receiver) and -23.5 ps (offload) at fakeram inputs and register-driven outputs | no negative slack after layout |
| Park registers of the rings | `make synth` | 2,948 registers, 1,566 um2 (receiver), 1,562 um2 (offload) | none stated |
| Layout at the layout size (N = 4,096, W = 256), WC and BC corners: 8 units of both builds (ingest of each build, wipe, peak, scheduler and registers of each build), the FFT whole at N = 16 and its stage, rotation, twiddle and frame modules at N = 4,096 (24 layouts), the 7 parts of the spectrum multiplier, 6 parts of the combiner, its squaring, float, slot and trial-lane modules, its accumulation-lane and group blocks, and both stages of the combiner around their blocks (54 layouts) | `make pnr` (`pnr-UNIT`, `pnr-report-UNIT`) | every net routed, 0 router DRC violations, worst hold +11.7 ps (FFT stage 0, BC), worst setup +40.5 ps (stage 1 of the combiner, WC), but for stage 2 of the combiner around its groups at -194.1 ps setup (WC) and -362.5 ps hold (WC); see `doc/implementation.rst` section 5 | 600 MHz, no violation (missed by stage 2 of the combiner, see Known Issues) |
| The same 54 routed netlists against their RTL | `make pnr` (`pnr-eq-UNIT`) | all equal | equal |
| Whole-build netlists at the layout size: reset from X with every control output known, global registers read back, and one pilot job (L5 pilot code, K = 2, one bin, W = 64) whose record equals the model | `make pnr-netlist` (`pnr-sim-reset-BUILD`, `pnr-sim-job-BUILD`) | reset: pass on both; job: offload pass from X in four states (65 s), receiver pass in the compiled two-state mode (3,016 s with its build, beside other work); see `doc/verification.rst` section 9 | pass |

## Running the Checks

CI runs `make ci`, which runs the jobs of

```
make lint elab test formal coverage mutants
```

as one parallel graph and prints each target's summary at the end.

`make test` and `make formal` print one line per test or proof and end
with `N passed, M failed`. `make coverage` runs every simulation test again
under Verilator and compares the coverage tool's summary with the targets.
`make acceptance` adds the full-size jobs and the statistical runs,
`make synth` synthesizes both builds at the full size and times their hold
at the fast corner, and `make pnr` lays out the units at the layout size,
checks the routed netlists for equivalence and runs the netlist tests,
all of them before it fails on any one.
On a machine of fewer than six cores `make ci` runs only the coverage runs
named in `dv/coverage/coverage.mk` and prints the runs that it leaves out,
and `make coverage` runs them all. `make ci-profile` lists the longest
jobs of the last run by processor time. The tools
that run each step, their versions and their commands are in
`tools/README.rst`. The test organisation and the known-failing convention
are described in `doc/verification.rst`.

## Memories

Every RAM is an instance of `sbk_ram_sp` (one read or one write per cycle)
or `sbk_ram_tp` (one read and one write per cycle), and both return read
data two cycles after the read. An array of up to 4,096 bits is built from
flops, and a larger one is tiled from the ASAP7 fakeram macros.
Simulation uses the project's own behavioural models of the macros in
`dv/macros`, and synthesis reads the macros' Liberty views.

## Known Issues

| Item | Reason |
|------|--------|
| Netlist timing margin | `make synth` meets 600 MHz in both builds (netlist +66.3 ps receiver, +47.4 ps offload, resets included) with synthesis aiming at 85 % of the period. At 90 % the offload netlist missed by 33.9 ps at an FFT twiddle product, and the netlist slack moves by up to 150 ps between runs after unrelated text changes (`doc/implementation.rst` section 4.5) |
| Synthesis estimate at clock crossings | The layout estimate of synthesis holds every path into the first stage of a synchronizer to the crossing limit of one core period, also a path from an input port whose input delay is far longer, and a miss there makes synthesis build the whole design for a longer clock. The front-end synchronizers therefore take `fe_rst_n` through a register. Any such path added later must be registered the same way (`doc/implementation.rst` section 2.2) |
| Hold before layout | On the full-size netlists with ideal clocks, 1,909 (receiver) and 2,149 (offload) endpoints miss hold by up to 23.5 ps, all at fakeram inputs and at outputs driven straight from registers. The layouts of section 5 of `doc/implementation.rst` meet hold after repair, but the full-size design has not been laid out |
| Combiner stage 2 timing | Stage 2 around its 16 group blocks (`comb-stage2-rest`) routes with every net and no router DRC fault, but misses setup by 194.1 ps at WC and hold by 362.5 ps (WC) and 229.5 ps (BC), so `make pnr` fails. Each of its 12,480 `bank_lanes` inputs feeds a register inside a group, about 500 ps down the stage's clock tree at WC, and timed against the ideal clock with its minimum delay of 83 ps needs hold delay of about that much; hold repair stops at its cap of buffers, and the hold delay on the inputs costs their setup. Laying out both stages together around their 80 blocks met hold but missed setup by 486.2 ps on the broadcasts across the array (`doc/implementation.rst` section 5.3) |
| Stage 2 lane order | Aligned trials now sit in lane `s + 16 p` and the tree takes its leaves by mode in hypothesis order. This is checked by the bit-exact combiner tests and the top-level tests, `top_ax_tie_rule` among them. An equivalence check of the new stage 2 against its earlier form, flat at about 290,000 cells with registers matched freely, ended without an answer after 1,357 s, because which register matches which depends on the mode of the pick it holds, and a proof split by mode has not been run |
| Layout coverage | There is no top-level layout, so the wires between units and between parts are untimed, except those between a stage of the combiner and its blocks. The FFT modules at N = 4,096 are timed together only in the whole 16-point layout. The spectrum multiplier and the combiner are laid out part by part, one instance of each lane or group module standing for all of its instances. Four combiner parts have more pins than a die at 40 % takes and run at 30, 11, 20 and 30 % |
| Equivalence settings | Thirty-one of the 54 routed-netlist proofs let an unknown RTL value take any value, and the receiver ingest's proof runs with the clock-domain rule off because it has two clocks |
| Receiver netlist job | The receiver netlist's job needs 842,000 core cycles, 828,000 of them to capture a slot at 20.46 MHz. It runs in the compiled two-state mode in about 36 to 50 minutes (2,136 s with its build on an earlier revision, 3,016 s on this one beside other work), and its outputs are checked for X from reset only by the four-state reset test. Each build's netlist job runs one seed |
| CI time | `.ci/run` took 31.0 minutes on all eight cores with every coverage run before the grouping of stage 2 (40.4 minutes after it, beside a layout run), and 54.3 minutes on two cores with the small-machine set while the other six cores were busy (37.6 minutes on an earlier revision with them idle after 17 minutes), against the half hour that CI aims at. A machine of fewer than six cores runs only the coverage runs of the small-machine set (`doc/verification.rst` sections 1.1 and 8.1) |
| Recovery checks at the layout size | Most per-landing recovery checks run at 54 dB-Hz at the layout size, 2.7 dB below the block signal-to-noise ratio of 45 dB-Hz at full size (`stats_layout_snr`), and receiver captures off the output-sample grid lose up to 5.8 dB more, so these checks can miss by noise under another random stream (per-job miss chances of about 1e-3 to 1e-2, not analysed test by test). `top_ax_exhaustive` and the rewrite tests run at 57 dB-Hz, and for the random-K pilot job, the receiver rewrite jobs and the jobs of `top_rx_regs_rings` the model must recover the signal without noise while the noisy record is compared word for word and its peak only reported, which checks conventions but not sensitivity (`dv/tb/README.rst`). `cold_start_short` runs 2.7 dB harder than 38 dB-Hz at full size |
| Combiner area | The 64 accumulation and 64 squaring lanes that keep exhaustive mode at 8 cycles a phase about triple the combiner's cells |
| Idle FFT at a job boundary | Only a context of weight 1 takes an early turn, one at a time, so with one backlogged context the FFT still idles about 1,193 cycles per boundary, and 732 with four at 4:2:1:1 (`top_ax_boundary_idle_one`, `top_ax_boundary_idle_four_full`). At weights other than 4:2:1:1 a 64-slot window can exceed a share by a fraction of a slot (2:1:1:1 gives 14 slots against 12.8, `doc/design_review.rst` R5-2). A priority context also holds the slot boundary while its next job waits for its last job's commits and end, and the FFT idles there (about 2,100 cycles in `top_ax_priority_queued`, not measured by a target) |
| Priority job queued behind its own context | A priority job submitted as the last bin of its context's running job is taken starts its first slot 8,418 to 8,426 cycles after submission, against 3,081-cycle bins, about 2.7 slots (`top_ax_priority_queued_start`, known failing). It begins only once the peak unit has taken the old job's end, and its noise pass then waits for an empty sequencer. A one-slot start needs the new noise pass to take the sequencer entry of the old job's waiting last bin, a second job in the job engine and a second record state in the peak unit (`doc/design_review.rst` R6-2). For the same reason the abort round of `top_ax_priority_overlap` finds no overlap of the two jobs and fails (known failing), while its rounds with an abort at the submission, a timeout and a full ring pass with every record bit-exact |
| Seed-pinned kill scenario | `top_ax_hang_random_s21`, `_s1`, `_s27` and `_s26` each require one round in which the starting job reads its snapshot during the fill of a killed frame. Seed 21 gives that round only under the random stream of the simulator of record, so its run fails under the coverage simulator and is listed as failing in `dv/coverage/exclusions.txt`. The other three seeds give it under both |
| Oldest priority job that cannot issue | A begun priority job that cannot be served is no longer counted as the oldest one waiting for a first slot, so `top_ax_priority_blocked_oldest` passes in the simulator of record. Under the coverage simulator's random stream one round still starts a slot late (4,154 cycles after submission, one bin of another priority context kept), so the rule does not yet cover every case (`doc/design_review.rst` R8-1, listed as failing in `dv/coverage/exclusions.txt`) |
| Priority hold checks | `assert_priority_running` stops requiring the hold for a priority context whose last bin is killed for another priority context until the rerun is taken, and `assert_hold_owner` sees the loss of the `!held` or ring-room term only while one priority context is configured (`doc/design_review.rst` R8-2, R8-3). No assertion checks that a load made while a begun, unserved priority job is eligible serves such a job. Two backlogged priority contexts alternate through an empty sequencer, about 5,190 cycles a slot (R8-4) |
| Priority kill in the discarding context | The discarding context's own rerun starts 5 to 9 cycles after a discard and is never speculative, so its priority kill cannot land 12 to 200 cycles after the discard. `top_ax_kill_offsets*` therefore kill a third context's speculative bin, and `top_ax_kill_own_context` places the discarding context's kill every third cycle from 36 cycles before to 3 after the discard (every cycle to 4 after in `top_ax_kill_own_context_sweep` of `make acceptance`). An offset on which the discard's own kill occupies the kill interface is covered by a landing one cycle later |
| Sequencer waits reached by one test each | The window interlock holds a write only when the combiner reads slower than 12 cycles a phase at W = 256, which `top_ax_interlock_window` alone reaches. The full-code-space header wait is backed twice, because the combiner takes a full-code-space header only while no such bin is open and the read count stays 0 while one is. Removing the header wait alone leaves every record bit-exact and is reported only by `assert_header_after_read_all`, and `assert_full_write_alone`, which stands where the interlock's full-code-space term was, fires only when all three holds are removed |
| Capture rule checks | The one core cycle in which a front-end reset request has arrived but the link still reads as linked is checked only by the slot proof and an assertion, and the one wait state of a capture refused for its partition is documented but not measured by a test (`doc/design_review.rst` section 9) |
| Snapshot reads after a kill | A block command that waits on the wipe's command port when a kill names its job is still taken as live work, so reads of an ended job's snapshot can follow its record with no bound while the engine is idle, and a bin cut by a priority kill went on being read for about 6,200 cycles in `top_ax_sched_random_s110`. Their data and errors are discarded and no record changes, but software cannot tell from the record when a snapshot buffer is free (`doc/design_review.rst` R9-6) |
| Core reset in a ring write | The AXI burst is left with fewer than 8 data beats, so the write interconnect must be reset with the core (`doc/interface.rst` section 5) |
| Proof depth | The AXI reader's beat order is bounded at 28 cycles, because its induction with the sample-accounting invariants does not finish in the proof's time limit. The ring proofs assume records reach the registers in job order per context and compare word 0 of each entry only, and the slot proof cuts the link state, so the rule that a slot is never read while capturing is not proved (`doc/verification.rst` section 7.3) |
| Port delay budgets | The input and output delays in `syn/sbk.sdc` are assumptions, not figures from the system. The unit layouts take the top-level port shares on unit ports |
| Four-state coverage | The per-landing tests start from a random two-state state. Two top-level tests, one per build, start from X in four states and cover one reset and one dual job at the layout size |
