..
   ==========================================================================
   implementation.rst : clocks, constraints and synthesis results
   ==========================================================================

=====================================
Springbok-ACQ Implementation
=====================================

Both builds are synthesized at the full size onto the ASAP7 RVT cells at
the slow corner (SS). Every RAM of more than 4,096 bits is a fakeram macro,
which synthesis reads as a black box through its Liberty timing view, never
through the simulation models. One constraint file, ``syn/sbk.sdc``, serves
both builds and uses only SDC commands that the OpenROAD flow also reads.
Netlists and reports are written under ``build/synth`` and are not kept in
the repository.

1. Clocks
=========

The clocks are defined on their ports as listed below. The front-end clock
exists in the receiver build only.

.. table:: Clocks

   ========== ========== ============ ============= ============ ===========
   Clock      Port       Frequency    Period        Setup margin Hold margin
   ========== ========== ============ ============= ============ ===========
   core_clk   core_clk   600 MHz      1,666.7 ps    40 ps        10 ps
   fe_clk     fe_clk     20.46 MHz    48,875.9 ps   100 ps       10 ps
   ========== ========== ============ ============= ============ ===========

The margins are set as clock uncertainty. Times in the constraint file are
in picoseconds and loads in femtofarads, the units of the ASAP7 cell
libraries. These libraries must be read before the macro libraries, whose
unit is the nanosecond, because the first library read sets the unit.

2. Constraints
==============

2.1 Ports
---------

Every port other than a clock has a separate minimum and maximum delay
relative to its own clock, given as a share of that clock's period in the
following table.

.. table:: Port delays

   ===================================== ========= ========= =========
   Ports                                 Clock     Maximum   Minimum
   ===================================== ========= ========= =========
   Inputs of the core domain             core_clk  30 %      5 %
   Outputs                               core_clk  30 %      \-3 %
   fe_rst_n, fe_valid, fe_i, fe_q        fe_clk    30 %      5 %
   ===================================== ========= ========= =========

The negative minimum output delay stands for a 50 ps hold requirement of
the receiving register. Every input is driven by a BUFx2 cell, every
output carries 2 fF, and the fan-out limit of the design is 16.

2.2 Exceptions
--------------

The timing exceptions and their reasons are given below. No other path is
excepted.

.. table:: Timing exceptions

   ======================= ============================ =========================================
   Exception               Paths                        Reason
   ======================= ============================ =========================================
   Maximum delay           Between core_clk and fe_clk  The clocks have no phase relation. Every
   1,666.7 ps without      in both directions           such path ends in a synchronizer, or in
   clock latency                                        the core register that samples a FIFO
                                                        entry after its Gray write pointer has
                                                        crossed. One core period keeps the bits
                                                        of a Gray pointer within one capture
                                                        cycle of each other and the entry stable
                                                        before the pointer that names it.
   False path, hold only   Between core_clk and fe_clk  A hold check between unrelated clocks has
                           in both directions           no meaning. The first synchronizer stage
                                                        absorbs any arrival time.
   ======================= ============================ =========================================

The maximum delay is written with ``-ignore_clock_latency``, the form of a
data-path-only limit that the OpenROAD timer reads.

The reset inputs are timed like any other input, in synthesis as well as
in layout. Every reset is synchronous and reaches its registers through
their data logic, and synthesis builds a buffer tree into the netlist
wherever a signal reaches eight or more data pins, so the reset nets are
already buffered in the netlist. The synchronizers into the front-end
domain take ``fe_rst_n`` through a register, because the layout estimate
of synthesis holds every path into their first stage to the crossing limit
of one core period, also the path from the reset port, whose input delay
of 30 % of the front-end period is far longer.

3. Running Synthesis
====================

Synthesis reads the ASAP7 libraries of the OpenROAD flow's platform from
``$(FLOW_HOME)/platforms/asap7/lib/NLDM``, which ``ASAP7_LIB_DIR`` can
override. The make targets are listed in the following table. The tool
that runs each step is named in ``tools/README.rst``.

.. table:: Synthesis targets

   ===================== ====================================================
   Target                Action
   ===================== ====================================================
   ``synth``             Both builds at the full size, then ``synth-hold``
                         and ``synth-report``
   ``synth-rx``          Receiver build ``sbk_top_rx`` from ``rtl/sbk_rx.f``
   ``synth-ax``          Offload build ``sbk_top_ax`` from ``rtl/sbk_ax.f``
   ``synth-hold``        Hold of both netlists at the fast corner
   ``synth-hold-rx``     Hold of the receiver netlist only
   ``synth-hold-ax``     Hold of the offload netlist only
   ``synth-report``      Summary of both builds from their reports
   ===================== ====================================================

Hold is timed on the written netlists with the fast-corner (FF) RVT cell
libraries of the same platform and the same constraint file, because
synthesis times setup only. The macro libraries have one corner, which
serves both checks. ``synth-hold-BUILD`` and ``synth-report`` read what
the last ``synth-BUILD`` left, so after a change of the RTL the whole
``make synth`` must be run again.

Synthesis builds for 85 % of the core period: ``tools/synth.tcl`` sets the
aim of the layout estimate to 0.85. The synthesis tool spends every
picosecond that its estimate leaves spare on area, with ripple adders and
array multipliers, so at the full period every such stage meets the
estimate exactly and misses the clock by 100 to 150 ps in the netlist as
written, which has no sizing or repair yet. An extra pipeline stage
alone therefore buys area and little slack. With an aim of 0.9, the
multipliers behind heavily loaded operand registers missed by up to 36 ps
in one build or the other, and which of them missed changed with every
change of the text (section 4.5). The constraint file keeps the 600 MHz
clock, and every report times against it. Against an aim of 0.9 on the
same RTL, the aim of 0.85 cost 0.3 % of the offload build's area and less
than 0.1 % of the receiver's.

The summary fails when a report, one of its sections or a line that it
needs is missing or cannot be parsed, when no netlist was written, when
the hold reports are missing, and when the run could not apply a
constraint. The units stay apart in the netlist so that cells and area are
counted by instance. So does the parked-record store ``u_regs/u_park``, a
part of ``u_regs`` that is counted but not timed apart.

One build took about four minutes of processor time on eight threads and
up to 3.5 GB of memory (``results.rpt``). The hold timing of one netlist
needs some 5 GB and runs mostly on one thread. On a shared machine,
``make -j2 synth`` took 8 minutes in all.

The files of each build are listed below.

.. table:: Files in build/synth/BUILD

   ===================== ====================================================
   File                  Content
   ===================== ====================================================
   netlist.v             Gate netlist, units kept as modules
   synth.log             Messages of the run, with the layout estimate
   results.rpt           Cells, registers, area, worst and total slack
   cells.rpt             Cell count and area by module, macros included
   registers.rpt         Registers of the design, each unit and each part
   paths.rpt             The 20 worst setup paths of the netlist
   paths_INSTANCE.rpt    The 5 worst setup paths ending in one unit
   paths_resets.rpt      The 5 worst setup paths from each reset input
   endpoints.rpt         The 1,000 worst endpoints, one line each
   crossings.rpt         Paths between the two clocks (receiver build)
   estimate.rpt          Latest paths of the layout estimate
   hold.log              Messages of the hold timing
   hold.rpt              Worst and total hold slack, failing endpoints
   hold_paths.rpt        The 20 worst hold paths
   hold_registers.rpt    The 5 worst hold paths into flip-flops
   hold_macros.rpt       The 5 worst hold paths into macro inputs
   hold_inputs.rpt       The 5 worst hold paths from inputs
   hold_outputs.rpt      The 5 worst hold paths to outputs
   hold_resets.rpt       The 5 worst hold paths from the reset inputs
   hold_endpoints.rpt    The 1,000 worst hold endpoints, one line each
   summary.txt           Summary printed by ``synth-report``
   summary.json          The same summary, for scripts
   ===================== ====================================================

4. Results
==========

4.1 Totals
----------

Two slack figures are given. The estimate includes the buffering, sizing,
wires and clock tree that layout adds. The netlist slack is timed on the
netlist as written, with ideal clocks and before the sizing and repair of
layout, so it overstates a miss wherever a small cell drives a large load.
Its only buffers are the trees that synthesis builds at signals with eight
or more data pins (section 2.2). The
estimate moves by some tens of picoseconds between runs after small changes
of the RTL, and the netlist slack by up to 150 ps, because any change of
the text draws the cells anew. The figures of sections 4.1 to 4.4, 4.6 and
4.7 were measured by one run of ``make synth`` at the full size, with the
synthesis aim of 0.85 and the resets timed, on revision ``020fe3f``, whose
RTL is that of this revision. Section 4.5 gives earlier runs, each with
the RTL that it ran on.

.. table:: Synthesis totals at the slow corner

   ============================== ============ ============ ===============
   Figure                         Receiver     Offload      Measured by
   ============================== ============ ============ ===============
   Cells, macros included         882,119      881,210      ``make synth``
   Registers                      175,452      175,906      ``make synth``
   Area, um2                      664,396      476,424      ``make synth``
   Macros                         278          222          ``make synth``
   Setup slack, estimate, ps      +166         +142         ``make synth``
   Worst slack, netlist, ps       +66.3        +47.4        ``make synth``
   Total negative slack, netlist  0 ps         0 ps         ``make synth``
   Failing endpoints, netlist     0            0            ``make synth``
   Worst from core_rst_n, ps      +126.8       +134.3       ``make synth``
   Worst from fe_rst_n, ps        +33,608.8    none         ``make synth``
   ============================== ============ ============ ===============

Both netlists meet the clock, and no endpoint of either lies within 20 ps
of the limit. The latest netlist path of the receiver build is a twiddle
product of FFT stage 1 (``address_q`` to ``real_mag_q``). That of the
offload build is a squaring product of a trial lane of combiner stage 2
(``magnitude`` to ``partials``). The reset figures are netlist slacks of
the paths from the reset ports (``paths_resets.rpt``). The latest path
from ``core_rst_n`` ends in the output queue of the FFT frames
(receiver) and in a scheduler entry (offload), and the estimate puts the
latest reset path of the two builds at +297.1 ps and +260.8 ps. Section
4.5 gives the fixes and the runs that led here. Hold is timed at the fast
corner and given in section 4.7.

4.2 Units
---------

The cells, registers, area and macros of each unit, and its worst netlist
path, are listed below. Area includes the macros of the unit, registers
exclude them, and depth counts the cells between the launching register
and the endpoint. The figures of ``u_regs`` include its part ``u_park``
(section 4.6).

.. table:: Units, receiver build (``make synth``)

   ========= ======== ========= ========== ========== ====== ======== =====
   Instance  Cells    Registers Area um2   Logic um2  Macros Worst ps Depth
   ========= ======== ========= ========== ========== ====== ======== =====
   u_ingest  6,380    1,388     188,705    889        56     +318.5   23
   u_wipe    36,910   7,676     5,384      5,384      0      +137.9   20
   u_fft     230,469  30,785    85,546     30,164     91     +66.3    20
   u_xmul    65,122   15,785    231,078    9,552      84     +112.9   22
   u_comb    457,256  101,064   139,732    68,252     36     +100.1   9
   u_peak    36,829   7,258     5,120      5,120      0      +163.6   20
   u_sched   19,028   4,615     3,333      2,756      7      +212.5   21
   u_regs    29,933   6,881     5,487      4,111      4      +199.8   27
   ========= ======== ========= ========== ========== ====== ======== =====

.. table:: Units, offload build (``make synth``)

   ========= ======== ========= ========== ========== ====== ======== =====
   Instance  Cells    Registers Area um2   Logic um2  Macros Worst ps Depth
   ========= ======== ========= ========== ========== ====== ======== =====
   u_ingest  4,803    1,087     1,760      660        4      +161.4   33
   u_wipe    36,779   7,756     5,377      5,377      0      +87.3    26
   u_fft     235,649  30,785    86,039     30,657     91     +70.7    30
   u_xmul    64,538   15,901    231,066    9,539      84     +97.0    24
   u_comb    450,718  101,064   139,248    67,768     36     +47.4    25
   u_peak    36,858   7,258     5,111      5,111      0      +109.0   27
   u_sched   21,112   4,985     3,605      3,028      7      +71.8    20
   u_regs    30,460   7,070     4,199      4,199      0      +110.8   25
   ========= ======== ========= ========== ========== ====== ======== =====

4.3 Macros
----------

The macros of each build, counted by kind, are given below.

.. table:: Macros by kind (``make synth``)

   ==================== ========== ==========
   Kind                 Receiver   Offload
   ==================== ========== ==========
   fakeram7_2048x39     148        92
   fakeram7_256x32      87         83
   fakeram7_128x64      20         20
   fakeregfile_128x64   16         20
   fakeregfile_32x46    7          7
   ==================== ========== ==========

4.4 Paths Near the Period
-------------------------

The latest register paths of the layout estimate are listed below, with
their slack against the 1,666.7 ps clock. ``estimate.rpt`` and the
summary list the same paths against the aim of 1,416.7 ps, so their
slacks there are 250 ps lower.

.. table:: Latest paths of the estimate (``make synth``)

   ======== ========= ====== ================================================
   Build    Slack ps  Depth  From and to
   ======== ========= ====== ================================================
   Receiver +165.7    31     u_fft/u_frames input (in_data_q) to
                             u_fft/g_stage[0] overflow flag (tail_overflow_q)
   Receiver +165.9    31     u_fft/u_frames input (in_data_q) to
                             u_fft/g_stage[0] overflow flag (frame_overflow_q)
   Offload  +142.0    26     u_comb/u_stage1.lane_first to
                             u_comb/u_stage1.g_lane[41] bank word (bank)
   Offload  +144.4    25     u_fft/g_stage[2] rotation (out_data) to
                             u_fft/g_stage[3] overflow flag (tail_overflow_q)
   ======== ========= ====== ================================================

4.5 Timing Fixes and Remaining Misses
-------------------------------------

Before the synthesis aim and the first fixes below, the netlist slack was
\-135 ps (receiver) and \-152 ps (offload), with more than 1,000 failing
endpoints in each build, and the estimate \+20 ps and \-15 ps. The changes
of the RTL for timing are:

* Synthesis aim of 0.9, now 0.85 (section 3). Alone, on the earlier RTL,
  0.9 brought the offload build to \-10.6 ps in the netlist and \+77 ps
  by the estimate (``tools/synth.tcl`` run by hand with the arguments of ``make
  synth-ax``).
* The spectrum store registers its write port with the bank decoded. The
  output window's write logic had run through the bank decode and address
  multiplexer into 16 macro address pins in one cycle (\-135 ps). Writes
  land one cycle later; ``written`` still follows the last write.
* The spectrum multiplier ``sbk_xmul_product`` splits its 30-bit digit sums
  and 29-bit digit join into two registered segments of at most 15 bits
  each. Synthesis had built them as ripple chains of 28 full adders that
  missed the clock by up to 75 ps by the estimate. The product took 8
  cycles instead of 6.
* The spectrum multiplier multiplies each code digit in two 5-bit pieces,
  the top piece of the high digit signed, and adds the two pieces of a
  digit in the next stage. Whole 9-bit and 10-bit digits had been built as
  arrays of up to ten rows behind the heavily loaded operand registers, and
  the receiver netlist missed by 36.2 ps on five of them (``op_c_re`` and
  ``op_c_im`` to ``part_high`` and ``part_low``, ``make synth`` on the RTL
  before the last two scheduler changes). The product takes 9 cycles
  instead of 8. The 16 credits of the FFT input queue count the products
  in flight, so the stream is not slowed.
* The squaring lanes of the combiner slice the products of the 11-bit
  halves into 4-bit pieces instead of 6-bit ones, so no partial product has
  more than four rows. The same run missed by 1.8 ps in the offload netlist
  on two of them in a full-code-space lane (``magnitude`` to ``partials``).
  The results and the latency are unchanged.
* The FFT twiddle sum stage splits each shifted partial product at the
  rounding point, so it adds 16-bit low parts and 22-bit high parts in
  place of a 38-bit sum, and the rounding stage adds the low carry. The
  arithmetic and the latency are unchanged.
* Stage 2 of the combiner forms the pilot sum ``R_sum - 2 minority`` over
  two stages, because ``R_sum`` reaches all 64 lanes and the 24-bit
  subtract behind that fan-out was the latest path of the offload
  estimate. The low 12 bits and their borrow are registered first, and the
  high 12 bits follow in the next stage. Stage 2 takes one cycle more, so
  the result queue of the combiner holds eight phases instead of four.
  With four, the credits of the queue had already bounded data mode, and
  the extra cycle would have slowed it from 5.00 to 5.25 cycles per
  phase. With eight, data E5b at K = 4 takes 2.62 cycles per phase
  instead of 5.00, and every other rate of ``comb_rate_s4`` and
  ``comb_mode_rate_s23`` is unchanged.
* The hypothesis stage of stage 2 reads the mode decoded and registered one
  stage earlier, because the mode selects the operands of all 64 lanes.
* The scheduler holds the context whose job is being begun one-hot beside
  ``begin_ctx``. The turn, flush and abort logic had decoded ``begin_ctx``
  late in the cycle, and the offload netlist missed by 30.3 ps at a job
  engine's ``end_fail_bin`` through that decode (``make synth`` before the
  change).
* The float conversion ``sbk_comb_float`` finds the exponent range in its
  first stage, beside the leading one. The length is compared with limits
  taken from the base alone (``255 - base`` and ``1 - base``), and the
  outcome is registered as two flags with the 8-bit exponent. The second
  stage only shifts the value and selects the word. It had added the base
  to the length and tested the sum there, and the outcome selected every bit
  of the statistic word, so the receiver netlist missed by 27.5 ps on
  72 endpoints of three squaring lanes (``length_q`` to ``stat``, ``make
  synth`` before the change). The results and the latency are unchanged.
* The synchronizers into the front-end domain take ``fe_rst_n`` through a
  register (section 2.2). Once the resets were timed, the receiver
  estimate missed by 1,983 ps on ``fe_rst_n`` into their first stages, and
  synthesis then aimed at a longer period for the whole build, which put
  the receiver netlist at +18.5 ps.

A change that took the butterfly's rounding one into its add as a carry
was measured and taken back: it put the schedule bit, read by slot from
the frame table, at the head of the carry chain, and the offload estimate
missed the clock by 60 ps.

The first run of ``make synth`` after the float change, before the slot
numbers, the early turn and the read address reset were merged, met the
clock in both builds by the estimate (+179 ps receiver, +136 ps offload)
and in the netlist (+5.2 ps receiver, +43.7 ps offload, no failing
endpoint), and none of the 1,000 latest netlist endpoints lay in the float
conversion. A second run, after a change of the reports only, wrote the
same netlist. The run on the merged RTL before its last two scheduler
changes met the estimate in both builds but missed in the netlist by
36.2 ps on six endpoints (receiver) and by 1.8 ps on two (offload), in the
spectrum multiplier, which had met at +64.3 ps in the run before, and in a
full-code-space lane.

The runs of ``make synth`` since then are listed below. Each changed the
text and so drew the cells anew.

.. table:: Recent runs of ``make synth``, netlist and estimate slack in ps

   =========================== ========== ========== ========== ==========
   RTL, synthesis aim          Receiver   Receiver   Offload    Offload
                               netlist    estimate   netlist    estimate
   =========================== ========== ========== ========== ==========
   Merged RTL, 0.9             +43.7      +171       +13.3      +143
   With both fixes, 0.9        +25.4      +161       \-33.9     +49
   With both fixes, 0.85       +80.7      +112       +48.3      +104
   Resets timed, 0.85          +18.5      \-1,983    +72.0      +179
   Registered fe_rst_n, 0.85   +102.0     +69        not run    not run
   Before kill check, 0.85     +43.7      +219       +36.9      +156
   Before stage 2 groups, 0.85 +74.8      +163       +81.4      +175
   Sign-off RTL, 0.85          +66.3      +166       +47.4      +142
   =========================== ========== ========== ========== ==========

On the merged RTL, both netlists met the clock. The spectrum
multiplier was at +116.0 ps (receiver) and +49.7 ps (offload), and the
latest offload paths were squaring lanes of stage 2 (+13.3 ps) and
twiddle products of the FFT (+14.1 ps). With the two fixes at the aim of
0.9, the squaring lanes moved to +71.8 ps (receiver) and +50.9 ps
(offload), and the digit pieces of the spectrum multiplier were at
+25.4 ps and +39.3 ps.
The offload netlist then missed by 33.9 ps at a twiddle product of FFT
stage 11 (``real_mag_q`` to ``partial_q``) and by 1.1 ps at a Farrow stage
of ``u_wipe``, both outside the changed units. The aim of 0.85 (section 3)
was taken for that reason. With it, both netlists met the clock, the
receiver at a squaring lane of stage 2 and the offload build at a twiddle
product of FFT stage 7. The digit pieces of the spectrum multiplier were at
+142.9 ps (receiver) and +69.1 ps (offload), and the squaring lanes at
+80.7 ps and +96.7 ps.

The last four rows were run with the resets timed. The first of them ran
on revision ``cd95dd4``, before the registered front-end reset, and the
second on the receiver build alone, on revision ``16349bd``. The third ran
on revision ``fed8c2c``, which holds the priority changes of the
scheduler, the FFT frame module, the split combiner stages, the feed and
code-store fixes of the spectrum multiplier and the DROPPED crossing. Its
latest netlist paths were twiddle products of the FFT in both builds. The
digit pieces of the spectrum multiplier were at +107.2 ps (receiver) and
+126.5 ps (offload), and the squaring lanes of ``u_comb`` at +76.0 ps (a
full-code-space lane) and +114.3 ps.

The row before the stage 2 groups is revision ``5cd6028``. Its RTL differs from that of ``fed8c2c`` only by one kill
check in the wipe window (``rtl/wipe/sbk_wipe_window.sv``), yet the
netlist slack rose by 31.1 ps and 44.5 ps and the receiver estimate fell
by 56 ps, because the cells were drawn anew. The digit pieces of the
spectrum multiplier are at +126.9 ps (receiver) and +125.8 ps (offload),
and the squaring lanes of ``u_comb`` at +109.2 ps (a full-code-space
lane) and +122.6 ps. The squares of the noise pass in ``u_comb`` (``magnitude`` to
``product``) are at +105.9 ps and +85.8 ps.

The sign-off row is the run of sections 4.1 to 4.4 (revision
``020fe3f``). Its RTL differs from that of ``5cd6028`` only in combiner
stage 2, whose slots and trial lanes are grouped (section 5.1). The
offload netlist slack fell by 34.0 ps, to a squaring product of a trial
lane (+47.4 ps), and the noise-pass squares of the offload build follow
at +59.4 ps.

4.6 Parked Records
------------------

The records parked while their ring is full are held in ``sbk_regs_park``
(instance ``u_regs/u_park``), one record for each context, and are counted
apart as a part of ``u_regs``. Of the 3,560 bits of the four records,
synthesis keeps 2,948 as registers. Their figures are given below.

.. table:: Parked records (``make synth``)

   ============================== ============ ============
   Figure                         Receiver     Offload
   ============================== ============ ============
   Cells                          10,979       10,989
   Registers                      2,948        2,948
   Area, um2                      1,566.1      1,562.0
   Register area, um2             859.6        859.6
   ============================== ============ ============

4.7 Hold at the Fast Corner
---------------------------

Hold is timed on the netlists of section 4.1 at the fast corner (FF) with
the 10 ps hold uncertainty and the port delays of ``syn/sbk.sdc``. The
clocks are ideal and the netlist has no hold repair yet, so a hold slack
here is the fastest path from a clock edge (the clock-to-output delay and
the logic that follows) less the hold time of the endpoint and the
uncertainty, with no clock skew. The figure tells which paths layout must
lengthen before the clock tree is built. It is not the sign-off figure,
which comes after the clock tree and hold repair of layout. The figures
are listed below.

.. table:: Hold at the fast corner, netlist with ideal clocks

   ============================== ============ ============ ===============
   Figure                         Receiver     Offload      Measured by
   ============================== ============ ============ ===============
   Worst hold slack, ps           \-19.6       \-23.5       ``make synth``
   Total negative hold slack, ps  \-20,914     \-24,562     ``make synth``
   Failing hold endpoints         1,909        2,149        ``make synth``
   Worst into flip-flops, ps      +11.7        +11.7        ``make synth``
   Worst into macro inputs, ps    \-11.5       \-11.5       ``make synth``
   Worst from inputs, ps          +81.7        +36.7        ``make synth``
   Worst from reset inputs, ps    +98.1        +61.7        ``make synth``
   Worst to outputs, ps           \-19.6       \-23.5       ``make synth``
   ============================== ============ ============ ===============

Every path into a flip-flop meets hold, so every failing endpoint is a
macro input or an output port. The fakeram macros ask a hold time of 50 ps
on their inputs, and a register that drives a macro pin through one
inverter reaches it after about 48.5 ps. The outputs carry a minimum delay
of \-3 % of the period, which asks 50 ps after the clock edge, and the
interrupt, APB and AXI outputs come straight from registers. Both kinds
are left to the hold repair of layout, which has not been run on these
netlists.

5. Layout
=========

5.1 Flow
--------

The builds are laid out at the layout size (``SBK_LAYOUT_SIZE``, N =
4,096, windows of up to 256 phases) unit by unit, because each build has
more than 800,000 cells at that size. A unit is synthesized alone, with its
interface ports flattened into one port per modport member (such as
``results.valid``), its parameters as in the build and every register
kept in its own polarity. The netlist is then placed and routed by the
OpenROAD flow scripts on the ASAP7 platform with ``pnr/config.mk`` and
``syn/sbk.sdc``. The units ``u_wipe`` and ``u_peak`` are the same RTL in
both builds and are laid out once. ``u_ingest``, ``u_sched`` and
``u_regs`` differ by build and are laid out for each.

Three units stay above 40,000 cells at the layout size. They are laid out
as listed below, and their cells are those of the offload build
synthesized whole at the layout size (``make pnr-synth-top-ax``).

.. table:: Layout of the units above 40,000 cells

   ========= ======== ===================================================
   Unit      Cells    Laid out as
   ========= ======== ===================================================
   u_fft     165,367  Each of its modules alone, at the layout size,
                      and the whole unit at N = 16 (``fft``)
   u_xmul    64,167   Each of its seven parts alone, at the layout size
   u_comb    460,579  Each of its eight parts, its two stages with their
                      lanes and groups as blocks (stage 2 misses timing),
                      and one instance of each lane, slot and group module
   ========= ======== ===================================================

At the layout size the FFT has twelve stages: ten delay-line stages
(``sbk_fft_sdf``) and two stages across the lanes of a beat
(``sbk_fft_cross``). A rotation (``sbk_fft_rotate``) follows the first
stage of each pair and a twiddle multiplier (``sbk_fft_twiddle``) the
second stage of the first five pairs. Every instance has its own value of
``STAGE`` or ``SPAN``, so each module is laid out once for every value
that ``sbk_fft`` gives it, 23 layouts in all. A rotation or twiddle
layout is named by the stage that it follows. The frame table, the input
control and the output queue form a module of their own
(``sbk_fft_frames``), so ``sbk_fft`` holds only instances and the rest of
the unit is laid out in ``fft-frames``. The FFT layouts at the layout size
are listed below.

.. table:: FFT layouts at N = 4,096

   ============ =================== ========= ================================
   Layout       Module              Parameter Delay line or contents
   ============ =================== ========= ================================
   fft-stage0   ``sbk_fft_sdf``     STAGE=0   512 beats, 9 fakeram7_256x32
   fft-stage1   ``sbk_fft_sdf``     STAGE=1   256 beats, 5 fakeram7_128x64
   fft-stage2   ``sbk_fft_sdf``     STAGE=2   128 beats, 5 fakeram7_128x64
   fft-stage3   ``sbk_fft_sdf``     STAGE=3   64 beats, 5 fakeram7_128x64
   fft-stage4   ``sbk_fft_sdf``     STAGE=4   32 beats, 5 fakeram7_128x64
   fft-stage5   ``sbk_fft_sdf``     STAGE=5   16 beats, flip-flops
   fft-stage6   ``sbk_fft_sdf``     STAGE=6   8 beats, flip-flops
   fft-stage7   ``sbk_fft_sdf``     STAGE=7   4 beats, flip-flops
   fft-stage8   ``sbk_fft_sdf``     STAGE=8   2 beats, flip-flops
   fft-stage9   ``sbk_fft_sdf``     STAGE=9   1 beat, flip-flops
   fft-stage10  ``sbk_fft_cross``   STAGE=10  Butterflies two lanes apart
   fft-stage11  ``sbk_fft_cross``   STAGE=11  Butterflies one lane apart
   fft-rotate0  ``sbk_fft_rotate``  SPAN=4096 Rotation after stage 0
   fft-rotate2  ``sbk_fft_rotate``  SPAN=1024 Rotation after stage 2
   fft-rotate4  ``sbk_fft_rotate``  SPAN=256  Rotation after stage 4
   fft-rotate6  ``sbk_fft_rotate``  SPAN=64   Rotation after stage 6
   fft-rotate8  ``sbk_fft_rotate``  SPAN=16   Rotation after stage 8
   fft-rotate10 ``sbk_fft_rotate``  SPAN=4    Rotation after stage 10
   fft-twiddle1 ``sbk_fft_twiddle`` SPAN=4096 Twiddle after stage 1
   fft-twiddle3 ``sbk_fft_twiddle`` SPAN=1024 Twiddle after stage 3
   fft-twiddle5 ``sbk_fft_twiddle`` SPAN=256  Twiddle after stage 5
   fft-twiddle7 ``sbk_fft_twiddle`` SPAN=64   Twiddle after stage 7
   fft-twiddle9 ``sbk_fft_twiddle`` SPAN=16   Twiddle after stage 9
   fft-frames   ``sbk_fft_frames``  none      Frame table, input control and
                                              output queue
   ============ =================== ========= ================================

A delay line of 144-bit beats that holds more than 4,096 bits is a
single-port RAM of two beats a word, which the RAM wrapper maps onto the
fakeram macros of the smallest footprint. The lines of stages 2 to 4 fill
64, 32 and 16 of the 128 words of their macros. The whole FFT is also laid
out at N = 16 (``SBK_LAYOUT_SMALL_FFT``, ``fft``), with two delay-line
stages, two stages across the lanes, two rotations and one twiddle
multiplier. That layout is kept because it is the only one in which the
stages are joined, so the paths between stage modules are timed there.
The testbench of the FFT runs at 16 points as well (``fft_small_s11``,
``fft_small_reset_s12`` and ``fft_small_round_trip_s13``).

The spectrum multiplier and the combiner have no size that brings them
below 40,000 cells. N is already reduced, and the four lanes of the
multiplier are the samples of one beat. The 64 lanes of the combiner
(``ACC_LANES`` and ``SQ_LANES``) are constants of its package that its
modes are written around: the exhaustive table takes lanes 16 to 31 and
a split data bin takes the upper half of the lanes. No other lane count
has been verified. Each module that the top module of these units
instantiates is therefore laid out as a unit of its own, with the same
flow, settings and constraint file. These parts are listed below.

.. table:: Parts laid out alone

   ================ =========================== ==================================
   Layout           Module                      Contents
   ================ =========================== ==================================
   xmul-feed        ``sbk_xmul_feed``           FFT input multiplexer, beat
                                                pipeline and the spectrum product
   xmul-spectrum    ``sbk_xmul_spectrum_store`` Signal and code spectra with
                                                maxima
   xmul-code        ``sbk_xmul_code_store``     Code chip store and secondary
                                                codes
   xmul-sequencer   ``sbk_xmul_sequencer``      Slot intake and FFT frame order
   xmul-queue       ``sbk_xmul_frame_queue``    Frames inside the FFT
   xmul-window      ``sbk_xmul_window``         FFT output routing and window
                                                filter
   xmul-interlock   ``sbk_xmul_interlock``      Combiner interlock, overflow and
                                                bin ends
   comb-control     ``sbk_comb_control``        Bin contexts, interlock, kill and
                                                result order
   comb-full        ``sbk_comb_full``           Full code space sums and results
   comb-operands    ``sbk_comb_operands``       Operand alignment and register
                                                file
   comb-order       ``sbk_comb_order``          Phase order of ready window
                                                indices
   comb-noise       ``sbk_comb_noise``          Noise pass sum
   comb-planes      ``sbk_comb_planes``         Plane buffer of 20 RAMs
   comb-square      ``sbk_comb_square``         Power of one trial sum, one of
                                                the 64 squaring lanes of stage 2
   comb-float       ``sbk_comb_float``          Statistic word of one squaring
                                                lane of stage 2
   comb-acc-lane    ``sbk_comb_acc_lane``       One of the 64 accumulation lanes
                                                of stage 1, with its bank word
   comb-slot        ``sbk_comb_slot``           Data sums of one of the 16
                                                alignment slots of stage 2
   comb-trial-lane  ``sbk_comb_trial_lane``     Pilot sum, trial and squaring of
                                                one of the 64 lanes of stage 2
   comb-group       ``sbk_comb_group``          One of the 16 groups of stage 2:
                                                an alignment slot and the four
                                                trial lanes that read it
   comb-stage1-rest ``sbk_comb_stage1``         Stage 1 with its lanes as blocks:
                                                issue, masks and operand
                                                broadcast
   comb-stage2-rest ``sbk_comb_stage2``         Stage 2 with its groups as
                                                blocks: picks, table entries
                                                and the largest-statistic tree
   ================ =========================== ==================================

The two stages of the combiner are built from modules that repeat. Stage
1 holds 64 accumulation lanes (``sbk_comb_acc_lane``), and stage 2 holds
16 groups (``sbk_comb_group``), each of one alignment slot
(``sbk_comb_slot``) and four trial lanes (``sbk_comb_trial_lane``), each
trial lane with one ``sbk_comb_square`` and one ``sbk_comb_float``. Every
instance of a module has the same parameters and none has a reset. A
group receives its number as a constant input (``slot``) and gives each
of its lanes its number (``index``), so one layout of each module stands
for all its instances. ``comb-square`` and ``comb-float`` lay out the two modules
of a squaring lane alone, ``sbk_comb_float`` at its default width, which
is the width of the stage (``WIDTH`` = ``POWER_W``, 45 bits).

The accumulation lane and group layouts are made as blocks, which bring
their supply up on M5 inside a ring (``SBK_BLOCK=1`` in ``pnr/config.mk``),
and each ends with an abstract: a LEF view and a Liberty timing model for
each corner. The stage layouts ``comb-stage1-rest`` and
``comb-stage2-rest`` are synthesized with the lane and group modules as
black boxes, and place and route those abstracts as macros
(``SBK_BLOCKS``), so the wires between a stage and its blocks are timed
against the blocks' models. The slot and trial lane are also laid out
alone, as ordinary parts. Other ports
that join two parts are timed at each end with the delays of a top-level
port, as for a unit.

A unit's clock and reset are ``clk`` and ``rst_n``, which the constraint
file takes in place of ``core_clk`` and ``core_rst_n``, and every port of
a unit is given the delays of a top-level port of its clock domain
(section 2.1). The reset inputs are timed as in synthesis (section 2.2).
Timing is signed off at two corners after extraction of the routed wires, as listed
below.

.. table:: Layout corners

   ======= ============================= ==================================
   Corner  Cell libraries                Checks
   ======= ============================= ==================================
   WC      ASAP7 RVT SS, fakeram macros  Setup and hold, core_clk, fe_clk
   BC      ASAP7 RVT FF, fakeram macros  Setup and hold, core_clk, fe_clk
   ======= ============================= ==================================

The layout settings that are not the platform's defaults are given in the
following table.

.. table:: Layout settings (``pnr/config.mk``)

   ======================= ============== ====================================
   Setting                 Value          Reason
   ======================= ============== ====================================
   CORE_UTILIZATION        40 %           Room for buffering and the halos
   PLACE_DENSITY           0.55
   MACRO_PLACE_HALO        8 um           Channel for the pins of a 64-bit
                                          macro, which sit on one edge
   HOLD_SLACK_MARGIN       15 ps          Hold repair aims at 15 ps of
                                          slack before routing
   POST_MACRO_PLACE_TCL    macro_grid.tcl Fakeram pins between M5 tracks
   POST_FINAL_REPORT_TCL   corners.tcl    Worst paths at each corner
   ======================= ============== ====================================

The lane and group blocks of the combiner and the two stages that hold them
differ from these settings as listed below.

.. table:: Settings of the combiner blocks and stages

   ======================= ============================== ====================
   Setting                 Value                          Reason
   ======================= ============================== ====================
   PDN_TCL, block          ``BLOCK_grid_strategy.tcl``    Supply pins on M5
                                                          inside a ring
   MAX_ROUTING_LAYER,      M5                             Leaves M6 and M7
   block                                                  over a block to the
                                                          stage
   PDN_TCL, stage          ``BLOCKS_grid_strategy.tcl``   M6 stripes join the
                                                          blocks' M5 pins
   CORE_MARGIN, stage      4 um                           Room for the M5 and
                                                          M6 ring
   MACRO_PLACE_HALO, stage 4 um                           Pins on every edge
                                                          of a block
   CTS_ARGS, stage 1       ``-no_insertion_delay`` added  Tree not balanced
                                                          against the lanes'
                                                          own trees
   MACRO_PLACEMENT_TCL,    ``pnr/block_array.tcl``, gaps  Groups in a 4 by 4
   stage 2                 of 12 um, channel of 40 um     array at the centre
   ======================= ============================== ====================

Four parts have more pins than the edge of such a die takes, so
``comb-control`` (4,273 pins) is placed at 30 %, ``comb-operands`` (4,832
pins) at 11 %, ``comb-stage1-rest`` (13,629 pins) at 20 % and
``comb-stage2-rest`` (12,973 pins) at 30 % utilization. The Makefile sets
these per layout.

The 40 RAMs of ``comb-planes`` take their address and write data straight
from the inputs, so that layout repairs hold a second time after the clock
tree (``POST_CTS_TCL``, ``pnr/hold_repair.tcl``), with a cap of 50 % added
buffers where the flow's own repair stops at 20 %. The Makefile sets the
cap per layout (``SBK_HOLD_BUFFERS``).

Every macro is moved after macro placement, by less than half a track
pitch, so that its M4 pins are centred on M4 tracks and lie midway
between two M5 tracks. The router reaches such a pin along M4 from
outside the macro. Where an M5 track crossed a pin, the router dropped
vias onto the pins, which came within 24 nm of the macro's M4 supply rails
and shorted adjacent pins, and ``u_ingest`` of the offload build ended
with more than 300 faults at its four register files.

5.2 Running Layout
------------------

The make targets of the layout are listed below. The flow runs under
``nice`` on four threads (``PNR_CORES``).

.. table:: Layout targets

   ======================= ==================================================
   Target                  Action
   ======================= ==================================================
   ``pnr``                 Every layout of section 5.1, then
                           ``pnr-report``, ``pnr-eq`` and ``pnr-netlist``,
                           all of which run before it fails on any one
   ``pnr-UNIT``            Synthesis and layout of one unit
   ``pnr-synth-UNIT``      Synthesis of one unit alone
   ``pnr-flow-UNIT``       Layout of the last netlist of ``pnr-synth-UNIT``,
                           and the abstract of a lane or group block
   ``pnr-report``          Figures of every layout
   ``pnr-eq``              Equivalence of every routed netlist with its RTL
   ``pnr-synth-top-BUILD`` Synthesis of a whole build at the layout size
   ``pnr-sim-BUILD``       Reset test and short job on that netlist
   ``pnr-sim``             The same on both netlists
   ``pnr-netlist``         Both ``pnr-synth-top-BUILD``, then ``pnr-sim``
   ======================= ==================================================

The units are named ``ax-ingest``, ``rx-ingest``, ``wipe``, ``peak``,
``ax-sched``, ``rx-sched``, ``ax-regs``, ``rx-regs`` and ``fft``, and the
parts by the layout names of section 5.1. ``xmul``, ``comb``,
``comb-stage1`` and ``comb-stage2`` (the whole stages) can be synthesized
and laid out by their own targets, but ``pnr`` leaves them out. ``pnr``
lays out the lanes and groups before the stages, and ``pnr-flow`` of a
stage fails while the abstract of one of its blocks is missing. The
equivalence check of a stage keeps its blocks as black boxes in the
reference as well. The report of
a layout fails when a file, metric or report section that it reads is
missing, when a net is left unrouted, and on any router DRC fault, antenna
fault or negative slack. The files of each unit are written under
``build/pnr/UNIT`` (``synth``, ``flow``, ``eq`` and ``summary.txt``).

5.3 Results
-----------

The figures below were measured on the RTL and constraints of this
revision by ``make pnr-UNIT``, then ``pnr-report-UNIT``, at the layout
size, with ``fft`` at 16 points. The row of ``wipe`` was measured after
the wipe's kill check in the activation cycle, and the other rows on the
revision before that check, whose RTL of those units is the same. Every
layout was run again once synthesis timed the reset inputs (section 2.2),
because that changes the netlist of a unit with a reset even where its
RTL is the same. The rows of ``comb-acc-lane``, ``comb-slot``,
``comb-trial-lane``, ``comb-group`` and the two stages were measured on
revision ``020fe3f``, after the grouping of stage 2, with the settings of
this revision, and the other layouts were not run again after that
change, which leaves their RTL as it was.
Cells are those of the routed netlist without tap and fill cells, macros
excluded, and the synthesized count is that of ``pnr-synth-UNIT``. Area is
that of the cells and macros, and slacks are the worst register, port and
crossing paths after extraction. Each layout ran on two threads
(``PNR_CORES=2``), two at a time on the eight-core machine beside other
work, at a load of 15 to 23. A layout took one to four minutes with its
synthesis, and ``comb-stage1-rest`` four and a half. The combiner rows of
``020fe3f`` ran on four threads, several at a time beside a CI run.
Every layout of section 5.1 has been laid out and routed, and all but
``comb-stage2-rest`` meet timing.

.. table:: Layouts at the layout size (``make pnr``)

   ================ ======== ======== ====== ======== ====== ====== ====== ====== ========== =====
   Layout           Synth.   Routed   Macros Area um2 WC     WC     BC     BC     Nets       DRC
                    cells    cells                    setup  hold   setup  hold   routed
   ================ ======== ======== ====== ======== ====== ====== ====== ====== ========== =====
   ax-ingest        5,252    7,195    4      2,043    +379.6 +44.3  +530.5 +15.1  all 7,748  0
   wipe             34,337   37,700   0      5,684    +147.0 +40.2  +501.4 +13.4  all 41,174 0
   peak             36,264   40,272   0      5,808    +258.9 +52.9  +738.4 +16.6  all 41,187 0
   ax-sched         21,074   25,623   6      4,102    +257.4 +44.6  +460.0 +14.7  all 27,751 0
   rx-sched         20,586   24,041   6      3,924    +274.5 +44.1  +480.8 +15.1  all 26,152 0
   rx-ingest        7,865    11,884   56     22,019   +182.9 +46.1  +433.8 +15.6  all 15,647 0
   rx-regs          32,248   40,591   4      6,670    +210.4 +45.2  +478.6 +12.9  all 41,912 0
   ax-regs          32,843   42,383   0      5,422    +246.3 +53.9  +479.7 +20.0  all 43,552 0
   fft              24,481   26,196   0      3,490    +294.3 +39.9  +529.3 +16.7  all 28,384 0
   fft-stage0       6,241    7,231    9      4,150    +316.9 +45.4  +744.9 +11.7  all 7,807  0
   fft-stage1       6,232    7,011    5      2,732    +331.4 +50.9  +748.8 +17.3  all 7,607  0
   fft-stage2       6,202    7,326    5      2,748    +305.1 +37.5  +745.6 +25.3  all 7,936  0
   fft-stage3       6,172    7,095    5      2,722    +357.2 +38.7  +764.6 +25.6  all 7,713  0
   fft-stage4       6,198    7,332    5      2,748    +314.2 +44.1  +743.0 +13.9  all 7,926  0
   fft-stage5       10,126   10,867   0      1,465    +253.2 +42.9  +712.9 +23.9  all 11,136 0
   fft-stage6       6,444    6,947    0      905      +256.9 +47.8  +713.5 +23.3  all 7,234  0
   fft-stage7       4,627    5,027    0      630      +253.0 +52.7  +712.3 +23.9  all 5,310  0
   fft-stage8       3,661    4,025    0      492      +249.7 +46.2  +710.9 +24.6  all 4,323  0
   fft-stage9       3,253    3,598    0      424      +240.0 +46.5  +704.9 +25.4  all 3,875  0
   fft-stage10      1,578    1,899    0      211      +262.0 +46.4  +713.7 +26.7  all 2,118  0
   fft-stage11      1,576    1,900    0      210      +253.3 +46.9  +703.4 +33.3  all 2,113  0
   fft-rotate0      1,116    1,454    0      164      +388.2 +42.3  +774.5 +31.4  all 1,613  0
   fft-rotate2      1,116    1,457    0      164      +380.6 +28.9  +772.7 +28.2  all 1,616  0
   fft-rotate4      1,097    1,438    0      163      +314.3 +54.2  +742.7 +21.8  all 1,597  0
   fft-rotate6      1,087    1,424    0      161      +312.0 +54.3  +740.2 +21.3  all 1,583  0
   fft-rotate8      1,088    1,426    0      160      +332.7 +49.3  +751.1 +22.2  all 1,585  0
   fft-rotate10     586      917      0      109      +370.3 +58.6  +769.2 +19.9  all 1,076  0
   fft-twiddle1     23,229   24,924   0      3,227    +314.3 +65.4  +799.5 +24.9  all 27,770 0
   fft-twiddle3     20,769   22,322   0      2,983    +288.3 +58.1  +826.7 +22.9  all 25,160 0
   fft-twiddle5     19,732   21,035   0      2,851    +286.8 +42.6  +873.2 +25.8  all 23,937 0
   fft-twiddle7     18,786   20,212   0      2,753    +284.6 +51.9  +855.3 +26.2  all 22,985 0
   fft-twiddle9     11,806   12,858   0      1,721    +305.2 +46.2  +843.1 +25.3  all 14,520 0
   fft-frames       2,920    3,804    0      491      +497.1 +19.9  +564.0 +23.7  all 4,171  0
   xmul-feed        35,235   40,262   0      5,693    +252.3 +37.3  +451.9 +13.0  all 44,161 0
   xmul-spectrum    11,515   20,772   80     31,226   +78.3  +40.7  +671.8 +16.3  all 23,515 0
   xmul-code        11,194   15,072   20     9,099    +474.9 +67.5  +583.4 +28.8  all 15,800 0
   xmul-sequencer   5,055    7,036    0      875      +331.7 +27.4  +482.0 +23.0  all 7,632  0
   xmul-queue       2,027    2,251    0      311      +586.5 +40.1  +860.0 +32.0  all 2,345  0
   xmul-window      1,634    2,089    0      251      +266.0 +29.8  +452.7 +30.7  all 2,423  0
   xmul-interlock   1,616    1,856    0      232      +292.3 +39.9  +468.0 +24.9  all 2,023  0
   comb-control     26,821   34,744   0      4,420    +204.3 +54.7  +424.4 +23.2  all 35,495 0
   comb-full        23,496   26,945   0      3,811    +291.2 +41.4  +465.3 +13.7  all 29,834 0
   comb-operands    13,586   16,068   0      1,931    +267.5 +50.6  +726.0 +18.6  all 20,593 0
   comb-order       11,553   11,990   0      1,701    +610.0 +45.7  +868.1 +20.1  all 12,018 0
   comb-noise       4,450    4,811    0      694      +338.9 +36.6  +858.5 +14.9  all 5,452  0
   comb-planes      3,904    14,776   40     16,095   +279.7 +55.5  +715.5 +33.6  all 18,394 0
   comb-square      2,574    2,792    0      427      +252.4 +37.3  +708.7 +15.6  all 3,394  0
   comb-float       461      574      0      76       +332.0 +36.8  +751.3 +13.3  all 633    0
   comb-acc-lane    1,475    1,749    0      229      +299.8 +66.3  +721.1 +25.5  all 1,917  0
   comb-slot        1,494    2,018    0      250      +305.8 +47.8  +727.5 +16.2  all 2,568  0
   comb-trial-lane  4,137    4,953    0      697      +305.0 +35.8  +734.1 +15.8  all 6,229  0
   comb-group       17,681   19,955   0      2,864    +266.8 +38.9  +717.4 +14.3  all 23,712 0
   comb-stage1-rest 8,005    41,266   64     43,004   +40.5  +49.3  +348.6 +14.8  all 54,823 0
   comb-stage2-rest 16,968   149,842  16     126,562  -194.1 -362.5 +332.3 -229.5 all        0
                                                                                  164,876
   ================ ======== ======== ====== ======== ====== ====== ====== ====== ========== =====

Slacks are in picoseconds. No layout has an antenna fault. The hold slack
at the fast corner (BC) is the smallest figure of every unit but
``xmul-window``, ``fft-frames`` and ``comb-stage1-rest``, at 12 to 34 ps
beyond the 10 ps hold uncertainty of the clock. The slacks of
``rx-ingest`` are the worst over its three path groups (``core_clk``,
``fe_clk`` and the maximum delay between the clocks, which has 1,384.5 ps
to spare at WC). Five layouts grow past 40,000 cells in layout
(``peak``, ``rx-regs``, ``ax-regs``, ``xmul-feed`` and
``comb-stage1-rest``) through buffers and repair, from fewer than 40,000
in synthesis. Of the FFT layouts at N = 4,096, the smallest setup slack is
+240.0 ps (``fft-stage9`` at WC) and the smallest hold slack +11.7 ps
(``fft-stage0`` at BC).

Apart from the combiner stages, the smallest setup slack is that of
``xmul-spectrum`` at WC, +78.3 ps, on a path from the input ``wr_data`` to
a register of the magnitude pipeline (``abs_value``).

``comb-planes`` takes the address and write data of its 40 RAMs straight
from its inputs, so about 2,900 macro pins need hold delay. In a first run
on this revision the hold repair stopped at its cap of buffers after the
clock tree and again after global routing, and 39 such pins missed hold by
up to 23.8 ps at WC and 20.7 ps at BC. The layout therefore repairs hold a
second time after the clock tree (``pnr/hold_repair.tcl``) with a cap of
50 % added buffers, and the row above is that of the second run.

``comb-stage1-rest`` places its 64 lane blocks on a die of 452 um, which
its 13,629 pins set. Its clock tree reaches the stage's registers after
about 400 ps at WC, while its inputs are timed against the ideal clock,
so every path from an input needs hold delay of about that much. With the
tree balanced against the trees inside the lane blocks (76 to 143 ps at
WC), the stage's own registers were clocked about 90 ps later again, and
the path from ``op_token`` through the plane selection to ``pilot_op``
missed setup at WC by 25.4 ps behind 8 hold delay cells. The stage is
therefore built without that balancing (``-no_insertion_delay``), and
the lane registers are timed through the blocks' models as before.

``comb-stage2-rest`` places its 16 group blocks (83 um each) in a 4 by 4
array at the centre of a die of 614 um and routes with no overflow and no
router DRC fault. It misses setup at WC by 194.1 ps and hold by 362.5 ps
at WC and 229.5 ps at BC. Its 12,480 inputs of ``bank_lanes`` each feed a
register inside a group, and the tree reaches the group pins after about
500 ps at WC, so each of these inputs, timed against the ideal clock with
its minimum delay of 83 ps, needs hold delay of about the tree's latency.
Hold repair stopped at its cap of buffers twice, after 18,353 and 30,410
delay cells, and the worst setup path, from ``bank_sum`` to ``pick_sum``,
carries 28 of them. The cap cannot be raised past 100 % of the cells, and
so many cells would be needed that the stage is not expected to close in
this form. The runs that led here are listed below.

.. table:: Attempts on combiner stage 2

   ================================ ======= ======= ======= =================
   Stage 2 layout                   WC      WC      BC      Routing
                                    setup   hold    hold
   ================================ ======= ======= ======= =================
   80 slot and lane blocks, macro   not     not     not     Overflow, 12,246
   placer, 30 % (``c6b44b1``)       timed   timed   timed   nets across 7,584
                                                            tracks
   16 groups, macro placer, 30 %    not     not     not     Run stopped in
                                    timed   timed   timed   global routing
   16 groups, array, 30 %           -194.1  -362.5  -229.5  All nets, 0 DRC
   16 groups, array, tree not       +2.7    -625.1  not     Stopped at the
   balanced against the groups      after   after   timed   second hold
                                    tree    tree            repair, whose cap
                                                            of 500 % was
                                                            refused
   Both stages together, 80 blocks  -486.2  +41.6   +14.8   All nets, 0 DRC
   in clusters of a group and its
   four lanes, 40 %
   ================================ ======= ======= ======= =================

The grouping of stage 2 keeps each slot's sums inside its group (section
5.1), which removed the overflow. The last row lays out both stages as
one part around all 80 blocks, with each group beside the four lanes
whose bank words it reads, so that the bank wires are timed between the
registers of one tree and need no hold delay. That layout met hold, but
missed setup at WC on about 1,800 endpoints: the broadcasts of stage 1
to its lanes and of stage 2 to its groups across an array of 528 um, the
tree of the largest statistic, and the inputs of stage 1 behind their
hold delay. It was run with a wrapper module of both stages that this
revision does not hold. The miss of ``comb-stage2-rest`` is listed among
the known issues of the README.

5.4 Equivalence
---------------

Each routed netlist is proved equal to the RTL of its unit or part, at
the size it was laid out at, by ``make pnr-eq`` (``pnr-eq-UNIT``). The
reference is written from the RTL with the unit's parameters and
defines, the macros are compared at their pins, registers are matched
freely (mode ``replace``) and the stages of the unit's synthesis guide
the search. A proof that ends without an answer
within its budget of 3,000 s fails. The results are listed below.

.. table:: Equivalence of the routed netlists (``make pnr-eq``)

   ================ ============ ============ =====================================
   Layout           Result       Proof time   An x of the RTL
   ================ ============ ============ =====================================
   ax-ingest        Equivalent   2 s          Any value (constant x in the RTL)
   wipe             Equivalent   83 s         Any value (constant x in the RTL)
   peak             Equivalent   49 s         Must agree (none found)
   ax-sched         Equivalent   12 s         Any value (constant x in the RTL)
   rx-sched         Equivalent   9 s          Any value (constant x in the RTL)
   rx-ingest        Equivalent   6 s          Any value (constant x in the RTL)
   rx-regs          Equivalent   16 s         Any value (constant x in the RTL)
   ax-regs          Equivalent   16 s         Any value (constant x in the RTL)
   fft              Equivalent   27 s         Any value (constant x in the RTL)
   fft-stage0       Equivalent   4 s          Any value (constant x in the RTL)
   fft-stage1       Equivalent   2 s          Any value (constant x in the RTL)
   fft-stage2       Equivalent   2 s          Any value (constant x in the RTL)
   fft-stage3       Equivalent   3 s          Any value (constant x in the RTL)
   fft-stage4       Equivalent   3 s          Any value (constant x in the RTL)
   fft-stage5       Equivalent   2 s          Any value (constant x in the RTL)
   fft-stage6       Equivalent   2 s          Any value (constant x in the RTL)
   fft-stage7       Equivalent   2 s          Any value (constant x in the RTL)
   fft-stage8       Equivalent   3 s          Any value (constant x in the RTL)
   fft-stage9       Equivalent   2 s          Any value (constant x in the RTL)
   fft-stage10      Equivalent   2 s          Must agree (none found)
   fft-stage11      Equivalent   2 s          Must agree (none found)
   fft-rotate0      Equivalent   2 s          Must agree (none found)
   fft-rotate2      Equivalent   1 s          Must agree (none found)
   fft-rotate4      Equivalent   2 s          Must agree (none found)
   fft-rotate6      Equivalent   1 s          Must agree (none found)
   fft-rotate8      Equivalent   1 s          Must agree (none found)
   fft-rotate10     Equivalent   1 s          Must agree (none found)
   fft-twiddle1     Equivalent   14 s         Any value (constant x in the RTL)
   fft-twiddle3     Equivalent   13 s         Any value (constant x in the RTL)
   fft-twiddle5     Equivalent   14 s         Any value (constant x in the RTL)
   fft-twiddle7     Equivalent   13 s         Any value (constant x in the RTL)
   fft-twiddle9     Equivalent   11 s         Any value (constant x in the RTL)
   fft-frames       Equivalent   2 s          Any value (constant x in the RTL)
   xmul-feed        Equivalent   70 s         Any value (constant x in the RTL)
   xmul-spectrum    Equivalent   5 s          Must agree (none found)
   xmul-code        Equivalent   5 s          Any value (constant x in the RTL)
   xmul-sequencer   Equivalent   6 s          Any value (constant x in the RTL)
   xmul-queue       Equivalent   2 s          Any value (constant x in the RTL)
   xmul-window      Equivalent   2 s          Must agree (none found)
   xmul-interlock   Equivalent   2 s          Any value (constant x in the RTL)
   comb-control     Equivalent   12 s         Any value (constant x in the RTL)
   comb-full        Equivalent   16 s         Must agree (none found)
   comb-operands    Equivalent   11 s         Must agree (none found)
   comb-order       Equivalent   4 s          Must agree (none found)
   comb-noise       Equivalent   3 s          Must agree (none found)
   comb-planes      Equivalent   2 s          Must agree (none found)
   comb-square      Equivalent   3 s          Must agree (none found)
   comb-float       Equivalent   1 s          Must agree (none found)
   comb-acc-lane    Equivalent   not timed    Must agree (none found)
   comb-slot        Equivalent   not timed    Must agree (none found)
   comb-trial-lane  Equivalent   not timed    Must agree (none found)
   comb-group       Equivalent   not timed    Must agree (none found)
   comb-stage1-rest Equivalent   not timed    Must agree (none found)
   comb-stage2-rest Equivalent   not timed    Any value (constant x in the RTL)
   ================ ============ ============ =====================================

Where the reference holds an x, the check lets the netlist take any value
there, because the RTL gives none. ``rx-ingest`` has two clocks, so its
proof leaves out the check for glitches on clocks and resets, and
crossings between the clocks are covered by the constraints alone. The
check fails as it should on three altered copies of routed netlists:
``ax-ingest`` with one AND gate changed to an OR gate, ``fft`` likewise
against the 16-point RTL, and ``comb-square`` with one OR gate changed to
an AND gate. It also fails on two copies of the routed ``fft-stage0``,
one with an AND gate changed to an OR gate and one with two read data
outputs of a fakeram macro swapped, so the macros compared at their pins
are checked as well. These altered copies were checked on earlier
revisions.

Every proof in the table ran right after its layout, on the same
revision, beside other work on the eight-core machine. A proof time is the
wall time of ``make pnr-eq-UNIT``, the writing of the reference included.
The six combiner proofs of revision ``020fe3f`` ran together in one make
call with the reports, and their times were not taken.

5.5 Parts Not Laid Out
----------------------

Every part of the combiner is below 40,000 cells at the layout size, and
every one is laid out. Stage 2 around its groups (``comb-stage2-rest``) is
routed but misses setup and hold (section 5.3). The stages are laid out
around their blocks and not in one piece. Stage 1 synthesized
whole at the layout size has
102,524 cells (``make pnr-synth-comb-stage1``). The units have not been
assembled into a layout of a whole build, so the wires between units, and
between the parts of ``u_xmul`` and ``u_comb`` other than a stage and its
blocks, are not timed. Each end of such a wire is timed against the port
delays of section 2.1 alone. The same holds for the wires between the FFT
modules at N = 4,096, which are timed together only in the 16-point
layout.

5.6 Netlist Simulation
----------------------

``make pnr-sim`` runs the top-level testbench on the netlists of
``pnr-synth-top-ax`` and ``pnr-synth-top-rx`` (814,861 and 831,030 cells),
with the ASAP7 cell models without timing and the project's macro models.
Each netlist gets a reset test from X in four states and one short job to
its record, which is compared with the model. The tests, the checks on the
control outputs and the results are given in section 9 of the verification
plan.

The job runs in four states from X in the offload build. The receiver
build's job spends nearly all its cycles capturing a slot at the front-end
rate, which is too long for a four-state run, so it runs in the
simulator's compiled mode in two states, and the four-state reset test
alone checks that build's outputs from X.
