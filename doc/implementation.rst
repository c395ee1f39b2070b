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
   Cells, macros included         513,712      511,692      ``make synth``
   Registers                      92,734       92,849       ``make synth``
   Area, um2                      607,020      420,448      ``make synth``
   Macro area, um2                536,699      349,984      ``make synth``
   Macros                         273          221          ``make synth``
   Setup slack, estimate, ps      +7           \-9          ``make synth``
   Worst slack, netlist, ps       \-269        \-254        ``make synth``
   Total negative slack, netlist  \-61,718 ps  \-82,054 ps  ``make synth``
   Worst crossing slack, ps       +1,397       no crossing  ``make synth``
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
   u_ingest  6,214    188,682    866        56     +250        18
   u_wipe    36,397   5,319      5,319      0      \-111       26
   u_fft     229,716  85,383     30,002     91     \-135       34
   u_xmul    59,009   229,918    8,391      84     \-126       29
   u_comb    121,830  88,729     17,249     36     \-270       32
   u_peak    30,771   4,390      4,390      0      \-27        28
   u_sched   8,642    1,705      1,211      6      \-46        26
   u_regs    21,005   2,887      2,887      0      \-192       19
   ========= ======== ========== ========== ====== =========== =======

.. table:: Units, offload build (``make synth``)

   ========= ======== ========== ========== ====== =========== =======
   Instance  Cells    Area um2   Logic um2  Macros Worst ps    Depth
   ========= ======== ========== ========== ====== =========== =======
   u_ingest  4,713    1,749      649        4      +39         28
   u_wipe    35,612   5,259      5,259      0      \-110       30
   u_fft     222,708  84,904     29,523     91     \-136       30
   u_xmul    60,125   230,047    8,521      84     \-90        31
   u_comb    126,966  89,379     17,899     36     \-238       27
   u_peak    30,762   4,385      4,385      0      \-58        32
   u_sched   9,115    1,778      1,284      6      \-61        25
   u_regs    21,294   2,918      2,918      0      \-254       19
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
   Offload  \-9       32     u_xmul/u_feed.u_product.part_high[58] to
                             u_xmul/u_feed.u_product.sum_high[57]
   Offload  \-3       32     u_xmul/u_feed.u_product.part_high[58] to
                             u_xmul/u_feed.u_product.sum_high[58]
   Offload  +16       31     u_xmul/u_feed.u_product.part_high[58] to
                             u_xmul/u_feed.u_product.sum_high[56]
   Offload  +27       28     u_comb/u_stage1.lane_first to
                             u_comb/u_stage1.g_lane[17].minority_acc[46]
   Receiver +7        34     u_comb/u_stage2.g_square[3].u_square.magnitude[23] to
                             u_comb/u_stage2.g_square[3].u_square.products[109]
   Receiver +23       32     u_comb/u_stage2.g_square[1].u_square.magnitude[0] to
                             u_comb/u_stage2.g_square[0].u_square.products[43]
   Receiver +24       30     u_fft/g_stage[1].g_twiddle.u_twiddle.real_mag_q[41] to
                             u_fft/g_stage[1].g_twiddle.u_twiddle.partial_q[674]
   Receiver +27       30     u_comb/u_stage2.g_square[1].u_square.magnitude[0] to
                             u_comb/u_stage2.g_square[2].u_square.products[43]
   ======== ========= ====== ================================================

The register paths that come closest to the period are the 11-bit squares
of the combiner (``u_comb``, magnitude to products) and the sums of high
partial products in the spectrum multiplier (``u_xmul``, part_high to
sum_high), each about 30 cells deep. The worst netlist paths are the same
squares and the APB read path of ``u_regs`` from ``paddr`` to ``prdata``,
which keeps 70 % of the period after the input delay. The twiddle tables
of ``u_fft`` are built from logic, and ``u_fft`` holds about 44 % of the
cells of each build.
