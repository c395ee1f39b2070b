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
       ^                          |  |  frames       | transforms
       |                          |  +--> sbk_fft ---+
       |                          | correlation planes
       |                          v
       |                      sbk_comb    symbol hypotheses per phase
       |                          | best statistic per phase
       |                          v
       +-----bin outcome----- sbk_peak    threshold, top 8 peaks, record
                                  | records
                                  v
                              sbk_regs    APB4 registers, interrupts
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
- Noise pass against a code that is not broadcast, replica transforms,
  conjugate products with pilot rotation, and the code-phase window.
- Combiner in dual mode (2H(N_d + K - 1) hypotheses, 76 for L5 at K = 10)
  and pilot mode (subtract-one rewrite, 180 accesses per phase for the L5
  pilot code at K = 20), with two sets of plane exponents.
- Threshold from the noise mean, top 8 peaks with neighbour exclusion,
  commit or discard of each bin, one retry of an overflowed bin with the
  safe schedule, and bins committed in index order.
- Four descriptor queues of four jobs with submission checks refused by
  PSLVERR, including per-context partitions of code sets, snapshot slots
  and the AXI window. Slots of the four contexts' jobs alternate by strict
  priority and deficit round robin, a priority job preempts a speculative
  bin, and abort, flush and timeout end one context's job only.
- APB registers for code loading, capture, submission, the most recent
  record of each context and its interrupt.

The registers, descriptor and record are specified in `doc/interface.rst`,
the arithmetic in `doc/datapath.rst` and the unit contracts in
`doc/units.rst`.

## Measured Results

Each figure names the make target that measured it.

| Figure | Measured by | Result | Target |
|--------|-------------|--------|--------|
| Per-landing tests, formal proofs included           | `make test` | 63 passed, 0 failed, 1 known issue | all pass |
| Steady-state bin interval, offload, full size, dual L5, K = 10, W = 2,048, AXI latency up to 600 cycles | `make acceptance` (`top_ax_bin_interval`) | 245,850 cycles | 280,000 cycles |
| Use-case-1 job, offload, full size, dual L5, K = 10, W = 2,048, 21 bins: record bit-exact, injected phase, bin and combination recovered | `make acceptance` (`top_ax_dual_full`) | pass, 5,232,863 cycles | pass |
| Full-size acceptance tests                          | `make acceptance` | 5 passed | all pass |
| Bin interval at the layout size, K = 10             | `make test` (`top_ax_bin_interval_short`) | 30,810 cycles | 35,000 cycles (the full-size target scaled by N) |
| Combiner cycles per phase, dual L5, K = 10          | `make test` (`comb_rate_s4`) | 10.00 | 12 |
| Hypotheses per phase, dual L5, K = 10               | `make test` (`comb_*`, `model_numpy`) | 76 | 76 |
| Accesses per phase, L5 pilot, K = 20                | `make test` (`model_numpy`, `comb_*`) | 180 | 180 |
| Line and branch coverage of the RTL after exclusions, measured before the last changes to the combiner's squares, the APB read path and the peak unit's job end | `make coverage` | 99.5 % lines, 97.8 % branches | 90 % |
| Mutants: 29 one-line RTL faults | `make mutants` | 23 killed, 4 proved equivalent, 2 waived | none survives, at most 2 waived |
| Formal proofs: sample FIFO, peak-list insertion, AXI reader slots (full), beat order (bounded, 28 cycles) | `make test` (`formal_*`) | all pass | all pass |
| Synthesis, full size, slow corner: setup slack by the layout estimate, and in the netlist before buffering and sizing | `make synth` | receiver +139 ps and -27.5 ps (72 endpoints), offload +43 ps and +2.9 ps; see `doc/implementation.rst` | 600 MHz |

## Running the Checks

CI runs

```
make lint elab test mutants
```

`make test` prints one line per test and ends with `N passed, M failed`.
`make acceptance` adds the full-size jobs, and `make synth` synthesizes
both builds at the full size. On an 8-core machine `make test` took about
two minutes, `make mutants` about four and `make acceptance` about seven.
The tools that run each step, their versions and their commands are in
`tools/README.rst`. The test organisation and the
known-failing convention are described in `doc/verification.rst`.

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
| Test `top_ax_e5a_pilot` fails | At seed 24 pilot alignment 53 wins at the injected phase and bin instead of 77. Their K = 8 windows differ in one chip up to sign, so they are not equivalent, and noise of 4.5 sigma in that block decides it. Such a swap has a probability of 1.3e-4 for this job (`dv/tb/README.rst`). The record matches the model |
| Exhaustive, data and full-code-space combiner modes | Not built yet in the combiner. The scheduler accepts such descriptors within the limits of `doc/interface.rst` |
| Statistical acceptance (detection statistic within 0.3 dB, false-alarm rate, cold-start detection) | Not built yet |
| Timing at 600 MHz | `make synth` meets the clock by the layout estimate in both builds (+139 ps receiver, +43 ps offload) and in the offload build's netlist. The receiver netlist misses by 27.5 ps on 72 endpoints, in the float normalizing stage of three of the combiner's squaring lanes (`length_q` to `stat`), whose best run gave +36.6 ps. Synthesis aims at 90 % of the period, because it spends any spare time on area (`doc/implementation.rst`, sections 3 and 4.5) |
| Hold, fast corner, layout, equivalence of the whole design | Not run. The layout size is still far above the size that places and routes whole |
| `make coverage` fails | In its last run nine cover points were never hit, among them two bins open in the combiner at once, dual mode beyond K = 10 (not a legal setting, so the bin must become an ignored one) and pilot mode at K = 10. The target is not yet part of CI, because its Verilator builds take 10 to 20 minutes |
| Scheduler queue | Its order and depth are asserted in simulation but not proved. The AXI reader's beat order is proved to 28 cycles only |
| Port delay budgets | The input and output delays in `syn/sbk.sdc` are assumptions, not figures from the system |
| Tests run in two-state simulation | The per-landing tests start from a random two-state state. Four-state runs of six top-level tests passed, but are not part of CI |
