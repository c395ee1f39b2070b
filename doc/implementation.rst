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
   False path              From core_rst_n and          The reset nets reach every register
                           fe_rst_n                     unbuffered until placement, so their
                                                        delay means nothing before then.
                                                        Layout can set ``SBK_TIME_RESETS=1``
                                                        to time them once the tree is built.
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
   ``synth``             Both builds at the full size, then ``synth-report``
   ``synth-rx``          Receiver build ``sbk_top_rx`` from ``rtl/sbk_rx.f``
   ``synth-ax``          Offload build ``sbk_top_ax`` from ``rtl/sbk_ax.f``
   ``synth-report``      Summary of both builds from their reports
   ===================== ====================================================

The summary fails when a report, one of its sections or a line that it
needs is missing or cannot be parsed, when no netlist was written, and when
the run could not apply a constraint. The
units stay apart in the netlist so that cells and area are counted by
instance. One build alone takes about four minutes on eight threads and
less than 2 GB of memory. The files of each build are listed below.

.. table:: Files in build/synth/BUILD

   ===================== ====================================================
   File                  Content
   ===================== ====================================================
   netlist.v             Gate netlist, units kept as modules
   synth.log             Messages of the run, with the layout estimate
   results.rpt           Cells, registers, area, worst and total slack
   cells.rpt             Cell count and area by module, macros included
   paths.rpt             The 20 worst setup paths of the netlist
   paths_INSTANCE.rpt    The 5 worst setup paths ending in one unit
   endpoints.rpt         The 1,000 worst endpoints, one line each
   crossings.rpt         Paths between the two clocks (receiver build)
   estimate.rpt          Latest paths of the layout estimate
   summary.txt           Summary printed by ``synth-report``
   summary.json          The same summary, for scripts
   ===================== ====================================================

4. Results
==========

4.1 Totals
----------

Two slack figures are given. The estimate includes the buffering, sizing,
wires and clock tree that layout adds. The netlist slack is timed on the
netlist as written, with ideal clocks and before any buffering or sizing,
so it overstates a miss wherever a small cell drives a large load. The
estimate moves by some tens of picoseconds between runs after small changes
of the RTL. All figures below were measured by ``make synth`` at the full
size.

.. table:: Synthesis totals at the slow corner

   ============================== ============ ============ ===============
   Figure                         Receiver     Offload      Measured by
   ============================== ============ ============ ===============
   Cells, macros included         520,445      514,662      ``make synth``
   Registers                      94,276       94,391       ``make synth``
   Area, um2                      608,076      420,912      ``make synth``
   Macros                         273          221          ``make synth``
   Setup slack, estimate, ps      +20          \-15         ``make synth``
   Worst slack, netlist, ps       \-135        \-152        ``make synth``
   Total negative slack, netlist  \-54,372 ps  \-98,664 ps  ``make synth``
   Hold slack                     not run      not run
   Fast corner                    not run      not run
   ============================== ============ ============ ===============

4.2 Units
---------

The cells, area and macros of each unit, and its worst netlist path, are
listed below. Area includes the macros of the unit, and depth counts the
cells between the launching register and the endpoint.

.. table:: Units, receiver build (``make synth``)

   ========= ======== ========== ========== ====== =========== =======
   Instance  Cells    Area um2   Logic um2  Macros Worst ps    Depth
   ========= ======== ========== ========== ====== =========== =======
   u_ingest  6,208    188,679    863        56     +206        21
   u_wipe    35,669   5,244      5,244      0      \-101       28
   u_fft     231,695  85,524     30,142     91     \-135       27
   u_xmul    59,374   229,948    8,421      84     \-135       23
   u_comb    126,668  89,661     18,181     36     \-54        27
   u_peak    30,892   4,406      4,406      0      \-48        28
   u_sched   8,590    1,701      1,206      6      \-93        26
   u_regs    21,182   2,904      2,904      0      +25         28
   ========= ======== ========== ========== ====== =========== =======

.. table:: Units, offload build (``make synth``)

   ========= ======== ========== ========== ====== =========== =======
   Instance  Cells    Area um2   Logic um2  Macros Worst ps    Depth
   ========= ======== ========== ========== ====== =========== =======
   u_ingest  4,704    1,747      647        4      \-9         26
   u_wipe    35,499   5,241      5,241      0      \-136       21
   u_fft     223,667  84,856     29,474     91     \-152       29
   u_xmul    60,194   230,038    8,512      84     \-144       32
   u_comb    128,512  89,884     18,404     36     \-68        27
   u_peak    31,047   4,404      4,404      0      \-75        31
   u_sched   9,284    1,791      1,297      6      \-54        29
   u_regs    21,342   2,923      2,923      0      +55         29
   ========= ======== ========== ========== ====== =========== =======

4.3 Macros
----------

The macros of each build, counted by kind, are given below.

.. table:: Macros by kind (``make synth``)

   ==================== ========== ==========
   Kind                 Receiver   Offload
   ==================== ========== ==========
   fakeram7_2048x39     148        92
   fakeram7_256x32      83         83
   fakeram7_128x64      20         20
   fakeregfile_128x64   16         20
   fakeregfile_32x46    6          6
   ==================== ========== ==========

4.4 Paths Near the Period
-------------------------

The latest register paths of the layout estimate are listed below.

.. table:: Latest paths of the estimate (``make synth``)

   ======== ========= ====== ================================================
   Build    Slack ps  Depth  From and to
   ======== ========= ====== ================================================
   Offload  \-15      30     u_sched/desc to u_sched/issue_carrier
   Offload  \-4       29     u_xmul/u_feed.u_product.part_low to
                             u_xmul/u_feed.u_product.sum_low
   Receiver +20       30     u_xmul/u_feed.u_product.op_c_re to
                             u_xmul/u_feed.u_product.part_high
   Receiver +20       25     u_comb/u_stage2.pick_sum to
                             u_comb/u_stage2.part_pilot
   ======== ========= ====== ================================================

The worst netlist paths are the twiddle multiplies of ``u_fft`` (operand or
magnitude to partial products, about 30 cells deep), the spectrum
multiplier and the window write address of ``u_xmul``, the Farrow products
of ``u_wipe``, and the per-bin carrier sum of ``u_sched``. The twiddle
tables of ``u_fft`` are built from logic, and ``u_fft`` holds about 44 % of
the cells of each build.
