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
  the capturing context, and a joined 22 ms snapshot.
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
  read errors end one context's job only.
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

Each figure names the make target that measured it. `make acceptance`
figures were measured by the named test alone
(`make SBK_ACCEPTANCE=1 test-NAME`). The cold-start trials and the
model-only statistics (`stats_*`) were measured before the last timing and
review fixes were merged, and the other acceptance figures on this
revision.

| Figure | Measured by | Result | Target |
|--------|-------------|--------|--------|
| Per-landing tests, formal proofs included | `make test` | 154 passed, 0 failed | all pass |
| Steady-state bin interval, offload, full size, dual L5, K = 10, W = 2,048, AXI latency up to 600 cycles | `make acceptance` (`top_ax_bin_interval`) | 245,850 cycles | 280,000 cycles |
| Use-case-1 job, offload, full size, dual L5, K = 10, W = 2,048, 21 bins: record bit-exact, injected phase, bin and combination recovered | `make acceptance` (`top_ax_dual_full`) | pass, 5,233,321 cycles | pass |
| Bin interval at the layout size, K = 10 | `make test` (`top_ax_bin_interval_short`) | 30,810 cycles | 35,000 cycles (the full-size target scaled by N) |
| Combiner cycles per phase, dual L5, K = 10 | `make test` (`comb_rate_s4`) | 10.00 | 12 |
| Combiner cycles per phase, exhaustive, K = 10 | `make test` (`comb_mode_rate_s23`) | 8.00 | 12 |
| Hypotheses per phase, dual L5, K = 10 | `make test` (`comb_*`, `model_numpy`) | 76 | 76 |
| Accesses per phase, L5 pilot, K = 20 | `make test` (`model_numpy`, `comb_*`, `top_ax_l5_pilot_k20`) | 180 | 180 |
| Per-phase false-alarm rate on noise only, exhaustive, K = 6, T = 747/16 for P_fa = 10^-2, layout size, engine, records bit-exact | `make test` (`top_ax_false_alarm`) | 0.0101 (166 of 16,384 phases) | 0.005 to 0.02 |
| The same at full size, engine, records bit-exact | `make acceptance` (`top_ax_false_alarm_full`) | 0.0109 (712 of 65,536 phases) | 0.005 to 0.02 |
| The same at full size, model, 200 jobs | `make acceptance` (`stats_false_alarm`) | 0.01035, 95 % interval 0.0102 to 0.0105 | 0.005 to 0.02 |
| Detection statistic against double-precision NumPy on the same 4-bit samples, dual L5, K = 10, full size, 32 to 45 dB-Hz, 70 cells | `make acceptance` (`stats_statistic_error`) | largest difference 0.021 dB | 0.3 dB |
| Use case 4, cold start at 38 dB-Hz over the full code space, 21 bins of 500 Hz, K = 1, B = 20, both channels, full size, engine, records bit-exact | `make acceptance` (`top_ax_cold_start_engine`) | 4 of 4 found, 10,555,525 core cycles per trial | 95 % found |
| Use case 4, the same trials on the model over 100 seeds | `make acceptance` (`top_ax_cold_start_model`) | 100 of 100 found | 95 % found |
| Use case 3, four backlogged contexts at 4:2:1:1, slots per context in every 64-slot window | `make test` (`top_ax_share`, `top_ax_share_hold`, `top_ax_sched_shares`) | within one slot of the share | within one slot |
| Use case 3, priority job's first slot after its submission | `make test` (`top_ax_priority`, `top_ax_priority_offsets`, `top_ax_sched_priority`) | within one slot | within one slot |
| Use case 3, other contexts' records under abort, timeout and read error | `make test` (`top_*_isolation_*`) | bit-identical to solo runs | bit-identical |
| Mutants: 30 one-line RTL faults | `make mutants` | 24 killed, 4 proved equivalent, 2 waived | none survives, at most 2 waived |
| Formal proofs: sample FIFO, peak-list insertion, AXI reader slots (full), beat order (bounded, 28 cycles), scheduler job engine end and issue (bounded, 24 cycles) | `make test` (`formal_*`) | all pass | all pass |
| Synthesis, full size, slow corner: setup slack by the layout estimate, and in the netlist before buffering and sizing | `make synth` | receiver +139 ps and -27.5 ps (72 endpoints), offload +43 ps and +2.9 ps; see `doc/implementation.rst` | 600 MHz |

## Running the Checks

CI runs

```
make lint elab test formal coverage mutants
```

`make test` prints one line per test and ends with `N passed, M failed`.
`make acceptance` adds the full-size jobs and the statistical runs, and
`make synth` synthesizes both builds at the full size. On an otherwise idle
8-core machine the whole CI run took about nine minutes. The tools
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
| Timing at 600 MHz | `make synth` meets the clock by the layout estimate in both builds (+139 ps receiver, +43 ps offload) and in the offload build's netlist. The receiver netlist misses by 27.5 ps on 72 endpoints, in the float normalizing stage of three of the combiner's squaring lanes (`length_q` to `stat`), whose best run gave +36.6 ps. Synthesis aims at 90 % of the period, because it spends any spare time on area (`doc/implementation.rst`, sections 3 and 4.5) |
| Hold, fast corner, layout, equivalence of the whole design | Not run. The layout size is still far above the size that places and routes whole |
| `make coverage` not re-run | The last figures (99.5 % lines, 97.8 % branches, nine cover points never hit) predate the data, exhaustive and full-code-space modes, the scheduler's job engines and the register unit with its rings. The target is not part of CI, because its Verilator builds take 10 to 40 minutes |
| Pilot and dual recovery checks can miss on noise | An alignment one chip away from the injected one can win at the test's C/N0. The analysed case (`top_ax_e5a_pilot`, seed 24, under an earlier random stream of the testbench) swapped alignments 53 and 77 with a probability of 1.3e-4 for that job (`dv/tb/README.rst`). With the current stream the test passes |
| Combiner phase rate on E5a codes | Dual mode at K = 10 and pilot mode at K = 20 on 100-chip codes take 20 cycles a phase, so at W = 2,048 each bin holds the FFT for about 16,384 cycles, a figure calculated from `doc/units.rst` section 5.2 and not measured |
| Combiner area | The 64 accumulation and 64 squaring lanes that keep exhaustive mode at 8 cycles a phase about triple the combiner's cells |
| Scheduler turn at a job boundary | A context keeps its turn while its next slot waits for its last bins to commit, so the datapath idles then. The cost was not measured |
| Filter-clearing kill after a discard | A priority kill's clearing kill replaces a discard's filter before the discarded bin's re-run has produced a result. This is safe because a result already under way reaches the peak unit within about 12 cycles, which no case was found to exceed, but the margin has not been proved |
| Ring park registers | The per-context registers that hold a record while its ring is full (about 2,800 flops) have not been synthesized or covered |
| `ring_tail_rewrite` timing | The test assumes its RING_TAIL write lands before the record arrives. The APB driver is shared with the ring reader, so another seed can move the write a few cycles later, where the test still passes but no longer exercises the case |
| Core reset in a ring write | The AXI burst is left with fewer than 8 data beats, so the write interconnect must be reset with the core (`doc/interface.rst` section 5) |
| Proof depth | The scheduler queue's order and depth are asserted in simulation but not proved. The job engine is proved to 24 cycles and the AXI reader's beat order to 28 |
| Port delay budgets | The input and output delays in `syn/sbk.sdc` are assumptions, not figures from the system |
| Tests run in two-state simulation | The per-landing tests start from a random two-state state. Four-state runs of six top-level tests passed, but are not part of CI |
