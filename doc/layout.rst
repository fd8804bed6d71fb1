====================================================
Villach-TNR Layout, Equivalence and Gate-Level Runs
====================================================

1 Design
========

The reduced build (``VTNR_MAX_WIDTH`` and ``VTNR_MAX_HEIGHT`` of 512) is laid
out on ASAP7 as one block, with every unit of ``vtnr_top`` kept as a module,
from one flow configuration (``layout/config.mk``) and one constraint file
(``layout/vtnr.sdc``). The reduced build limits the frame size, which shrinks
only the stores and counters that follow it, such as the line buffer, the
spatial filter's line store and the input stage's decimator and block-sum
buffers. The estimators, the composer and the caches do not scale with the
frame, so every unit is laid out whole at the sizes of the reduced build, and
the netlist is almost as large as the full one. The full build is
synthesized and timed only (``doc/synthesis.rst``).

``make pnr`` runs the steps in the table below, in this order. The target is
outside CI and fails when any step fails. The steps after the layout run
even when one of them fails, and the target then names each step that
failed.

=============== ================================================ ==================================
Step            Content                                          Fails when
=============== ================================================ ==================================
Synthesis       Reduced build with the units kept, from the      synthesis fails, or a unit loses
                RTL, as in ``make equiv`` (section 3.1)          the ports of its source
Layout          Floorplan to the final report (section 2.1)      the flow fails
Judgement       ``layout/pnr_summary.py`` on the flow's reports  any check of section 2.1 fails
                (section 2.1)
Equivalence     ``make equiv`` on the routed netlist             any module is not proved
                (section 3)
Gate-level test ``top_smoke`` by ``make gate`` on the            the test or the check of the
                synthesized netlist, from unknown state          control outputs fails
                (section 4)
=============== ================================================ ==================================

``make equiv`` synthesizes and proves the same netlist on its own, and ``make
gate`` runs top-level tests on it or, with ``GATE_NETLIST``, on the routed
one. Each target fails when a tool fails, when a report or log is missing, or
when a line that it reads cannot be parsed. The tools that run each step are
named in ``tools/README.rst``.

The table below gives the netlist that ``make equiv`` wrote from the RTL of
this build on 3 threads, which is the one laid out in section 2. The
synthesis step of ``make pnr``, run on its own on 2 threads, wrote an
identical netlist from the same RTL in 284 s.

=================================== =================
Figure                              Value
=================================== =================
Cells                               964,848
Registers                           208,935
Macros                              128
Area                                213,009.2 um2
Estimated worst slack               +241 ps
Unbuffered worst slack              -20.8 ps
Wall time                           117 s
Measured by                         ``make equiv``
=================================== =================

The estimate names the path from ``i_rst_n`` to ``o_apb_prdata[0]``, which
crosses ``vtnr_regs``, as its latest. The unbuffered timing gives its worst
path from ``u_field_join``'s item FIFO read pointer to
``u_field_writer.item_base_r[39]``, across the border of the two units and
nets of 111 and 114 loads that have no buffer tree before layout. Layout
meets both (section 2.3). The flat netlist of ``make synth-reduced`` is
described in ``doc/synthesis.rst`` section 4.1.

The targets read the RTL in ``rtl/`` of the work tree. ``SOURCE_ROOT=DIR``
makes ``make pnr``, ``make equiv``, ``make synth-reduced`` and ``make gate``
read ``DIR/rtl`` and ``DIR/dv`` instead, so that a copy of a revision can be
checked while the work tree changes. ``make pnr`` always synthesizes again,
so the netlist that it lays out is never older than that RTL.

2 Layout
========

2.1 Flow
--------

The stock OpenROAD flow scripts take the netlist as it is and run floorplan,
macro placement, placement, clock tree, timing repair, global and detailed
routing, fill and the final report, then merge the GDS. The units stay
modules (``OPENROAD_HIERARCHICAL``), and repair may add no port to a module
and remove none. Every port of a unit keeps a buffer or tie of its own. The
floorplan removes logic whose outputs nobody reads, which across a unit
border would take the driver of an output bit that the next unit ignores, so
the driver of every unit port bit is held until the floorplan ends. Drivers
of constant bits and of bits that nothing outside the unit reads stay held
to the end, because repair otherwise disconnects such a port. A bit that
drives a port of the block counts as read, so that repair can size and
buffer its driver. Held, the drivers of the DMA's AXI address and control
outputs left 95 pins over the slew limit and 2 over the capacitance limit.

A repair that copies the driver of a unit output, or splits the loads of its
net, places the new cell inside the driver's unit and, having no new port,
leaves the loads on the old side without a driver in the parent module. The
placer therefore keeps none of its timing repairs (``GPL_KEEP_OVERFLOW`` of
0) and timing repair copies no gate (``SKIP_GATE_CLONING``). Splits by the
repair of slew and capacitance still happen. In the run of section 2.2 the
only loads that they dropped were unit input bits that no cell reads, which
hold no place on a routed net (section 3.3).

The files of the layout are listed in the table below.

========================= ===================================================
File                      Content
========================= ===================================================
``layout/config.mk``      Flow settings (platform, corners, macros, floorplan)
``layout/vtnr.sdc``       Clock and port constraints of the layout
``layout/pins.tcl``       Keeps port pins off the edge segments that face a
                          macro, run before pin placement
``layout/corners.tcl``    Worst setup and hold paths by corner, written after
                          the final report
``layout/pnr_summary.py`` Reads the figures below from the flow's reports
========================= ===================================================

The settings are given in the table below.

================================ ==========================================
Setting                          Value
================================ ==========================================
Platform                         ASAP7, RVT cells
Corners                          WC (SS, 0.63 V, 100 C) for setup and hold,
                                 BC (FF, 0.77 V, 25 C) for hold
Clock                            3125 ps (320 MHz) on ``i_clk``
Input and output delay, max      1250 ps (40% of the period), every port
                                 but ``i_clk``, from the clock pin of
                                 ``u_regs.slverr_r``
Input delay, min                 30 ps, from the clock pin of
                                 ``u_regs.slverr_r``
Output delay, min                -35 ps (a far hold time of 35 ps), from
                                 the clock pin of ``u_regs.slverr_r``
Core utilisation at floorplan    40%
Core margin                      10 um on every side
Placement density                0.55
Macro halo                       10 um by 10 um
Pin spacing                      1 um or more, M4 and M5
Pin exclusion                    edge segments facing a macro closer than
                                 10 um (the core margin) to the die edge,
                                 widened by 5 um
Repair margins                   20 ps setup, 5 ps hold, 35% slew,
                                 10% capacitance
Placer repairs kept              none
Gate copies in timing repair     none
Macros                           the macros of ``doc/synthesis.rst`` 3.1,
                                 from the platform's LEF and Liberty, without
                                 ``fakeregfile_128x64``
================================ ==========================================

The far side of every port is taken to be clocked through a tree with the
same insertion delay as the block's own. Every input and output delay,
maximum and minimum, is therefore given from the clock pin of one flip-flop
of the block, whose clock arrival holds the insertion delay of each corner,
and not from ``i_clk``. The far side so keeps its 40% of the period on inputs
and outputs alike at both corners, and hold is checked against a far clock
that arrives with the block's. Before the clock tree is built the clocks are
ideal and the pin's clock arrives at 0. The minimum input delay is the
clock-to-output time of the far flip-flop, just under that of the fastest
flip-flop of the library at the BC corner (32 ps). The far hold time is the
largest of the library's flip-flops at the BC corner.

The macro Liberty files hold one corner, so they are read at both corners.
The macros have abstracts and no layout, so their GDS cells are allowed to be
empty (``GDS_ALLOW_EMPTY``).

The table below gives the checks of ``layout/pnr_summary.py``. Each one fails
the target when it is missed, and also when its report, log or figure is
missing or cannot be read. The reports are those of the flow's folders in
``pnr/`` of the build folder.

===================== ========================================= ===============================================
Check                 Read from                                 Target
===================== ========================================= ===============================================
Final parasitics      ``6_final.spef``, ``6_report.log``        final timing from extracted parasitics
Setup and hold        ``6_setup_WC.rpt`` and the three others,  worst slack 0 ps or more and 0 violations in
                      ``6_report.json``                         the final metrics, every reported path 0 ps or
                                                                more, and the reports' worst slack within
                                                                0.01 ps of the metrics
Report corners        ``6_setup_WC.rpt`` and the three others   every path of each report at the corner and of
                                                                the path type (max for setup, min for hold)
                                                                that its file name gives
Router violations     ``5_2_route.json``, ``5_route_drc.rpt``   0 counted, 0 left uncounted, and the report
                                                                lists as many as the router counts
Nets routed           ``5_2_route.json``, ``5_2_route.log``,    every net of the design taken by the router,
                      ``6_report.json``, ``6_final.def``        no record of unrouted nets in the log, and
                                                                every net of two connections or more wired in
                                                                the final DEF
Antenna violations    ``5_2_route.json``, ``5_2_route.log``,    0 nets and 0 pins, the last check of the log
                      ``drt_antennas.log``                      and the nets listed in the report agreeing
                                                                with the metrics
Slew and capacitance  ``6_report.json``                         0 pins over the slew limit and 0 over the
                                                                capacitance limit of their cell
Clock                 ``6_1_fill.sdc``                          one clock, 3125 ps on ``i_clk``
Port delays           ``6_1_fill.sdc``, ``6_final.v``,          a minimum and a maximum delay, each for both
                      ``layout/vtnr.sdc``                       edges, on every port but ``i_clk``, each at the
                                                                value that ``layout/vtnr.sdc`` sets
Timing exceptions     ``layout/vtnr.sdc``, ``6_1_fill.sdc``     a reason just above each exception of
                                                                ``layout/vtnr.sdc``, and no exception in
                                                                ``6_1_fill.sdc`` that ``layout/vtnr.sdc``
                                                                does not hold
Final constraints     ``6_final.sdc``, ``6_1_fill.sdc``         the same clocks, port delays and exceptions
Units                 ``rtl/vtnr_top.sv``, ``6_final.v``        every unit that ``vtnr_top`` places is a
                                                                module of the routed netlist with cells
===================== ========================================= ===============================================

``6_1_fill.sdc`` holds the constraints with which the final report timed the
layout, and ``6_final.sdc`` is the copy that is handed on. The values that
``layout/vtnr.sdc`` sets are worked out from its variables, so the port delay
check follows that file and the settings table above. An exception is matched
with braces and spacing removed. Its reason is a comment line of words
directly above it, and a blank line or a ruled section line there does not
count.

The summary finds a net that has no wire at all, but not one that keeps part
of its wire and has lost the connection to a single pin. The router's count
of violations and the flow's own record of unrouted nets were not checked
against such a net.

The table below lists the make variables of the target.

================== ========= ====================================================
Variable           Default   Meaning
================== ========= ====================================================
``PNR_CORES``      6         Threads of the flow
``PNR_RESUME``     0         1 continues a run that stopped, from its last
                             finished stage, if the RTL still gives its netlist
``PNR_GATE_TESTS`` top_smoke Top-level tests run on the synthesized netlist
================== ========= ====================================================

Detailed routing takes the most memory of the flow's stages, 13.1 GB on 4
cores and 13.2 GB on 5 (section 2.2), and the other stages take about 10 GB,
so a core adds little memory and 6 cores leave two to other jobs on a machine
of 8 cores and 24 GB.

2.2 Results
-----------

One run of ``make pnr`` was made on the netlist of section 1, in the work
tree of this build, on 4 cores. The table below gives its figures, read by
``layout/pnr_summary.py`` from the flow's final metrics and reports, with the
timing taken from extracted parasitics. The target of every slack is 0 ps or
more and the target of the router and antenna violations is 0.

======================================== ================
Figure                                   Value
======================================== ================
Die area                                 566,509 um2
Core area                                536,452 um2
Cell area                                226,596 um2
Macro area                               76,495 um2
Utilisation of the core                  42.2%
Macros                                   128
Port bits                                840
Hold buffers, clock tree stage           2,307
Hold buffers, global route stage         13,962
Setup worst slack, WC                    +187.95 ps
Setup worst slack, BC                    +380.34 ps
Hold worst slack, WC                     +24.89 ps
Hold worst slack, BC                     +14.36 ps
Setup and hold violations                0
Router violations                        0
Antenna violations                       0
Cores                                    4
Wall time                                2,406 s
Measured by                              ``make pnr``
======================================== ================

The flow's stages took 7.9 minutes in global placement, 12.1 in the clock
tree stage, 3.1 in global route and 4.9 in detailed routing, which peaked at
13.1 GB, the most of any stage. After timing repair at global route the
setup slack was +144.3 ps by the global route's parasitics.

A second layout of the same netlist on 5 cores, made by the flow step of
``make pnr`` alone, gave every figure of the table above again. The table
below gives the further figures that ``layout/pnr_summary.py`` read from it.
Its flow took 3,603 s on a machine that ran other jobs at the same time, with
17.0 minutes in global placement, 14.9 in the clock tree stage, 5.3 in global
route and 5.9 in detailed routing, which peaked at 13.2 GB. ``make pnr`` has
not been run whole, from synthesis to the gate-level test, on this RTL.

======================================== =================================
Figure                                   Value
======================================== =================================
Nets taken by the router                 1,120,760 and 2 supply nets, all
                                         of the design's 1,120,762
Nets of two connections or more, no wire 0
Router violations not counted            0
Antenna violations, nets and pins        0 and 0
Clock of the final timing                3125 ps on ``i_clk``
Ports with a minimum and a maximum delay 839 of 839 (all but ``i_clk``)
Input delay, max and min                 1250 ps and 30 ps
Output delay, max and min                1250 ps and -35 ps
Timing exceptions                        0
Units with cells in the routed netlist   18 of 18
Slew limit violations                    95
Capacitance limit violations             2
Measured by                              ``layout/pnr_summary.py`` on
                                         the layout of ``make pnr``
======================================== =================================

The slew and capacitance figures miss their target of 0 (section 2.1), so
``layout/pnr_summary.py`` fails on this layout.

2.3 Worst Paths
---------------

The table below gives the worst path of each check and corner, from the
final reports (``6_setup_WC.rpt`` and the three others) of the run of
section 2.2.

===== ====== ========== ============================================================ =========================================================================================
Check Corner Slack      Start point                                                  End point
===== ====== ========== ============================================================ =========================================================================================
setup WC     +187.95 ps ``i_rst_n``                                                  ``o_m_axis_tvalid``
setup BC     +380.34 ps ``i_rst_n``                                                  ``o_m_axi_arvalid``
hold  WC     +24.89 ps  ``u_coarse/u_load/u_band.req_r[56]``                         ``u_dma/u_rd.g_split[4].u_split.addr_r[21]``
hold  BC     +14.36 ps  ``u_warp/write_even_addr_r[0]``                              ``u_warp/g_window[0].u_even.g_macro.g_row[0].g_col[6].g_32x46.u_macro``
===== ====== ========== ============================================================ =========================================================================================

The five worst setup paths of each corner are the reset's paths to the valid
outputs and ``o_s_axis_tready``, which must be low in the cycle in which the
reset is sampled. At WC they are followed by ``o_m_axi_arvalid``
(+195.1 ps), ``o_s_axis_tready`` (+214.4 ps), ``o_m_axi_wvalid``
(+253.7 ps) and ``o_m_axi_awvalid`` (+263.5 ps).

Every port delay is taken from the clock pin of ``u_regs.slverr_r``
(section 2.1). On the worst path at WC the clock reaches that pin 684.9 ps
after ``i_clk`` at the launch edge and 647.0 ps after it at the capture edge,
so the input's data leaves 684.9 ps late and the output's is required
647.0 ps late, as the far side's clock tree would take them. No path from an input to a register, nor from a
register to an output, is among the five worst of either corner.

3 Equivalence
=============

3.1 Method
----------

The flat netlist of ``make synth-reduced`` is too large to be proved in one
piece, so ``make equiv`` proves the design unit by unit.

The target first synthesizes the reduced build again, with the script,
libraries, constraints and settings of ``make synth-reduced`` and one change.
Every child of ``vtnr_top`` and the children of ``vtnr_composer``,
``vtnr_composer_refine``, ``vtnr_input`` and ``vtnr_coarse`` (``EQ_SPLIT``)
are kept as modules
with the names and ports of their sources, and no logic is optimised across
their borders. These four units are split further because, as whole units,
they gave no answer within the budget of a job. The FIFO wrapper appears with many parameter sets and stays inside
its parents (``EQ_INLINE``). The SAD array is kept in both
``vtnr_composer_refine`` and ``vtnr_fine``, with different tag widths, and
is proved once for each. A unit kept with several parameter sets gets a
suffixed module name in the netlist, and its reference is written with the
parameters of the instance that the parent's netlist names.

The two SAD arrays and ``vtnr_input`` are proved with hints
(``EQ_HINT_UNITS``). Before its job starts, each such module is synthesized
again on its own with the parameters of its instance, the cell choice and
design rules of the reduced build and a constraint on the clock alone, with
the units that it holds as black boxes, as in its reference. The
intermediate stages of that run are given to the checker. The hints only
guide the search, and the job still passes only on a proof. Without them
neither array gave an answer. Without them the job of ``vtnr_input`` gave a
proof or no answer depending on the netlist and on the threads of the job,
because the checker must find by itself the register bits that synthesis
merged as twins, held as constants reached from the reset or dropped as
unread. With them it was proved on every netlist tried, and a fault planted
in a copy of the netlist (a deliberate test fault) was found.

Each module of this netlist is then proved against a reference of the same
module, written from the RTL with the defines of the reduced build, in which
every register and memory is kept and nothing is optimised. The units that a
module instantiates are black boxes in its reference and are compared at
their pins, as are the RAM macros. ``vtnr_top`` is proved in the same way,
with its 18 units as black boxes. Every module of the netlist is proved and
every black box stands for a module that is proved on its own, so together
the jobs cover the whole netlist.

Every job runs on the one clock ``i_clk``. Both designs start with
``i_rst_n`` low for two cycles (``EQ_RESET_CYCLES``), after which each
power-up state of the netlist must act as one of the RTL. Every unit takes
``i_rst_n`` directly from the port of ``vtnr_top``, so the same reset holds
at each unit. The RTL's unknown values are free, so the netlist must agree
whatever value an unknown takes. The target prints one line per unit and
passes only when every job ends in a proof. A difference, a refused input, a
run out of its time or memory budget, or no answer fails it.

3.2 Netlists
------------

Two netlists are proved: the one that ``make equiv`` writes
(``syn/reduced_units/vtnr_top.v`` in the build folder) and the routed one
that ``make pnr`` writes from it (``6_final.v`` of the flow's results), given
as ``EQ_NETLIST``. The checker refuses a path through a symbolic link, so the
routed netlist is copied into a folder of its own first.

The routed netlist can hold nets with loads and no driver, in ``vtnr_top``
or in a unit that holds kept modules, where a repair split the loads of a
unit output (section 2.1). Before the routed netlist is proved,
``tools/equiv_unread.py`` connects each such net to the net that now carries
the unit output, or module input, that drove it in the netlist that was laid
out (``EQ_LAID_OUT``, by default the one synthesized in the same build
folder, which ``make pnr`` lays out). It does so only where every load of
the net is a unit input bit that no cell of its unit reads, directly or
through a child module, and fails the target for any other net without a
driver. No cell sees a changed value, and no wire of the layout changes,
because these pins have no cell behind them. Every restored net is printed.
The flat netlist of ``make synth-reduced`` is not laid out and is not proved. The
kept borders give the units netlist more cells and area than the flat one,
because registers and logic that are equal on both sides of a
border are no longer shared.

3.3 Results
-----------

The table below gives the result of each module of the synthesized netlist of
section 1 (``make equiv``) and of the routed netlist of section 2.2 (``make
equiv EQ_NETLIST=...``), both proved in the work tree of this build, each
module against the same reference, with a budget of 4,800 s and 5 GB a job.
The synthesized netlist ran two jobs at a time on two threads each, and the
routed one two jobs at a time on one thread each (``EQ_JOBS`` and
``EQ_THREADS``). The two SAD arrays ran with hints, whose synthesis is left
out of the wall times. The machine ran other jobs at the same time, so the
wall times vary with its load.

============================== ======= =========== ======= ============ ========== =======
Module                         Cells   Synthesized Time    Routed cells Routed     Time
============================== ======= =========== ======= ============ ========== =======
``vtnr_cache``                 210,532 equivalent  75 s    227,532      equivalent 155 s
``vtnr_composer_refine``       197,418 equivalent  76 s    208,762      equivalent 389 s
``vtnr_fine``                  113,636 equivalent  27 s    128,093      equivalent 184 s
``vtnr_coarse_search``         48,026  equivalent  37 s    57,624       equivalent 121 s
``vtnr_sad_array`` (fine)      45,989  equivalent  26 s    48,517       equivalent 124 s
``vtnr_sad_array`` (refine)    45,949  equivalent  24 s    48,560       equivalent 112 s
``vtnr_coarse_select``         36,254  equivalent  10 s    38,893       equivalent 34 s
``vtnr_warp``                  30,894  equivalent  14 s    39,066       equivalent 47 s
``vtnr_coarse_load``           29,002  equivalent  6 s     33,581       equivalent 25 s
``vtnr_input_dec``             22,912  equivalent  5 s     24,997       equivalent 17 s
``vtnr_input_bsum``            17,714  equivalent  4 s     18,482       equivalent 15 s
``vtnr_filter``                17,677  equivalent  22 s    19,839       equivalent 184 s
``vtnr_dma``                   17,326  equivalent  5 s     20,999       equivalent 21 s
``vtnr_seq``                   14,758  equivalent  4 s     16,584       equivalent 15 s
``vtnr_composer_load``         11,366  equivalent  3 s     12,328       equivalent 8 s
``vtnr_spatial``               10,691  equivalent  10 s    12,109       equivalent 21 s
``vtnr_composer``              10,446  equivalent  3 s     14,233       equivalent 8 s
``vtnr_coarse_result``         10,026  equivalent  3 s     10,903       equivalent 9 s
``vtnr_field_join``            9,873   equivalent  1 s     10,480       equivalent 6 s
``vtnr_stats``                 8,786   equivalent  4 s     9,115        equivalent 13 s
``vtnr_confidence``            8,578   equivalent  2 s     10,552       equivalent 6 s
``vtnr_input``                 8,109   no answer   3,715 s 8,756        no answer  3,805 s
``vtnr_field_writer``          6,296   equivalent  2 s     7,278        equivalent 3 s
``vtnr_writeout``              6,261   equivalent  6 s     7,163        equivalent 13 s
``vtnr_emitter``               5,875   equivalent  2 s     6,189        equivalent 4 s
``vtnr_coarse_surface``        5,573   equivalent  1 s     5,955        equivalent 2 s
``vtnr_composer_front``        4,442   equivalent  2 s     4,746        equivalent 3 s
``vtnr_composer_band``         3,199   equivalent  1 s     4,278        equivalent 2 s
``vtnr_linebuf``               3,107   equivalent  2 s     4,012        equivalent 5 s
``vtnr_coarse``                2,507   equivalent  1 s     2,811        equivalent 2 s
``vtnr_regs``                  1,466   equivalent  0 s     1,602        equivalent 1 s
``vtnr_input_slice``           169     equivalent  0 s     196          equivalent 1 s
``vtnr_top``                   20      equivalent  0 s     6,054        equivalent 2 s
============================== ======= =========== ======= ============ ========== =======

``make equiv`` proved 32 of the 33 modules of the synthesized netlist, the six
modules of ``vtnr_coarse`` among them. Its job of ``vtnr_input`` had no
answer after 3,009 s and was stopped to free the cores for the routed
proofs. A second job on the same netlist, by ``make equiv`` with that netlist
as ``EQ_NETLIST``, ``EQ_ONLY=vtnr_input`` and ``EQ_HINT_UNITS=vtnr_input``,
ended without an answer when its search had used its share of the budget,
after 3,715 s (the time in the table). Its hints were not used, because the
hint synthesis flattens the three child modules that are black boxes in the
job. The checker found no relation between the registers of the netlist and
of the reference, and left 1,051 output bits undecided, the first of them
``o_lb_req[101]``. A job outside the target with the same inputs and
registers that no reset sets allowed any value chosen after the reset also
gave no answer, in 1,689 s. On the routed netlist ``make equiv
EQ_NETLIST=...`` proved 32 of the 33 modules, and its job of ``vtnr_input``,
with the same unused hints, ended without an answer after 3,805 s in the
same way.

Before the proof of the routed netlist, 19 top-level nets without a driver
were connected again (section 3.2). Thirteen carry bits of the DMA's read
data that the composer does not read, and six carry bits of the context
table, each of which four to ten units do not read. Every one was driven by
the output of ``vtnr_dma`` or ``vtnr_seq`` in the netlist that was laid out.

4 Gate-Level Tests
==================

4.1 Method
----------

``make gate`` runs top-level tests of ``dv/tests/top.list`` on the netlist of
``make equiv`` in the four-state simulator, or on another netlist with the
units kept, such as the routed one, given as ``GATE_NETLIST``. The fill, tap
and decap cells of the routed netlist are empty modules of the platform's
cell models. The file list is ``dv/tb/tb.f``
with ``rtl/vtnr.f`` replaced by the RTL packages, the RAM models
``rtl/vtnr_ram_sp_model.sv`` and ``rtl/vtnr_ram_1r1w_model.sv``, the netlist
and the platform's cell models (RVT, without timing). Each macro of the
netlist is simulated by the RAM model of its size
(``syn/vtnr_macro_models.sv``). Every flip-flop and RAM word starts unknown.
``VTNR_GATE_LEVEL`` is defined, so that the testbench can leave out monitors
that read nets inside the RTL units, which the netlist does not have.

``syn/vtnr_gate_check.sv`` is bound to the netlist. From the first clock edge
that samples ``i_rst_n`` low, it checks at every rising edge that every valid
and ready output, ``o_apb_pready`` and ``o_irq`` are 0 or 1, and that
``o_apb_pslverr`` is 0 or 1 while ``o_apb_pready`` is high. It prints the
number of edges checked, and a run with no edge checked fails. A test passes
when the simulator exits 0, the testbench prints ``TEST PASSED`` and no
error, and the check passes.

4.2 Results
-----------

The table below gives the three tests of the default ``GATE_TESTS`` list,
run by ``make gate`` on the routed netlist of section 2.2
(``GATE_NETLIST``), and ``top_smoke``, run by ``make gate`` on the
synthesized netlist of section 1, all in the work tree of this build. Each
test ran in a call of its own on one thread.

=============================== =========== ====== ============================== ========= ==========
Test                            Netlist     Result Figures                        Edges     Wall time
                                                                                  checked
=============================== =========== ====== ============================== ========= ==========
``top_motion_accuracy_b16``     routed      pass   128x96, 11 frames, 98.6% of    145,351   2,458 s
                                                   350 blocks within a quarter
                                                   pixel (target 95%)
``top_random_s11``              routed      pass   232x72 and 107x73, filter on,  145,801   3,058 s
                                                   8 frames
``top_motion_read_error_b16``   routed      pass   96x96, read errors in frames   122,642   3,462 s
                                                   5 to 7, 9 frames
``top_smoke``                   synthesized pass   64x64, 5 frames                38,238    305 s
=============================== =========== ====== ============================== ========= ==========

Every frame of every test matched the reference model, and the check of
section 4.1 found every control output known at every edge after reset, in
all four tests. ``top_motion_accuracy_b16`` ran with the testbench whose
accuracy phantom is built from fixed draws, so it gives the same frames in
both simulators. ``top_random_s11`` and ``top_motion_read_error_b16`` ran
with the testbench before that change, which touches only that phantom.
``top_motion_accuracy_b16`` was not run on the synthesized netlist.

5 Known Issues and Limits
=========================

The list below gives the open issues and limits of these targets.

* ``vtnr_input`` is not proved on the synthesized netlist nor on the routed
  one: each job ended without an answer (3,715 s and 3,805 s), the checker
  finding no relation between the registers (section 3.3). Every other
  module of both netlists, the six of ``vtnr_coarse`` among them, is proved.
* The routed netlist is proved with 19 top-level connections to unit input
  bits that no cell reads restored first (sections 3.2 and 3.3). The router
  writes these nets without a driver, and the proof covers the netlist with
  them connected as in the netlist that was laid out.
* The placer keeps none of its timing repairs and timing repair copies no
  gate (section 2.1), which gives up some of the timing that these repairs
  could win.
* The layout is of the reduced build. The full build (478 macros) has not
  been laid out, and its synthesis figures are in ``doc/synthesis.rst``.
* The worst setup paths are the reset's paths to the valid outputs and
  ``o_s_axis_tready``, which pass between ports under the 20% of the period
  that the port budget leaves them (section 2.3). Such paths depend on where
  the pins are placed, and the pin placer does not keep related pins
  together. Keeping the APB pins, or the reset and the valid outputs, in one
  group at pin placement (``layout/pins.tcl``) has not been tried.
* Every port delay is taken from the clock pin of ``u_regs.slverr_r``, which
  stands for the far side's clock. Where a far flip-flop is clocked earlier
  than this pin, the hold checks of its inputs and the setup checks of its
  outputs are optimistic, and where it is clocked later, the setup checks of
  its inputs and the hold checks of its outputs.
* The drivers of constant unit port bits, and of bits that no logic outside
  the unit reads, are held through layout, so they are never sized.
* The macro Liberty files hold one corner, so the macros are timed alike at
  WC and BC.
* Detailed routing of the reduced netlist peaks at 13.1 GB, and global
  placement and global route at about 10 GB (section 2.2), so the layout
  needs most of a machine of 24 GB.
* The gate-level runs are without timing. The macro views return the RAM
  models' data, so they do not show the undefined read data that the real
  macros give after an idle cycle.
* The targets read the work tree by default, so they must be run again on
  later revisions.
