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

The table below gives the netlist that the synthesis step of the ``make
pnr`` of section 2.2 wrote from the RTL of this build on 2 threads
(``SYN_THREADS``), which is the one laid out. ``make equiv`` writes the same
netlist byte for byte from the same RTL. A run on 3 threads gave a netlist
that differs in ``vtnr_input``.

=================================== =================
Figure                              Value
=================================== =================
Cells                               964,848
Registers                           208,935
Macros                              128
Area                                213,009.2 um2
Estimated worst slack               +241 ps
Unbuffered worst slack              -20.8 ps
Wall time                           225 s
Measured by                         ``make pnr``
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

One plain ``make pnr`` was run on a clean copy of this build, on 6 cores,
and passed every step of section 1. The table below gives the figures that
``layout/pnr_summary.py`` read from its final metrics and reports, with the
timing taken from extracted parasitics. The target of every slack is 0 ps or
more and the target of every count of violations is 0.

======================================== =================================
Figure                                   Value
======================================== =================================
Die area                                 566,509 um2
Core area                                536,452 um2
Cell area                                226,031 um2
Macro area                               76,495 um2
Utilisation of the core                  42.1%
Macros                                   128
Port bits                                840
Hold buffers, clock tree stage           1,299
Hold buffers, global route stage         13,201
Setup worst slack, WC                    +177.60 ps
Setup worst slack, BC                    +379.19 ps
Hold worst slack, WC                     +36.07 ps
Hold worst slack, BC                     +3.25 ps
Setup and hold violations                0
Router violations                        0, none left uncounted
Antenna violations, nets and pins        0 and 0
Slew and capacitance limit violations    0 and 0
Nets taken by the router                 all 1,110,323 and 2 supply nets
Nets of two connections or more, no wire 0
Clock of the final timing                3125 ps on ``i_clk``
Ports with a minimum and a maximum delay 839 of 839 (all but ``i_clk``)
Input delay, max and min                 1250 ps and 30 ps
Output delay, max and min                1250 ps and -35 ps
Timing exceptions                        0
Units with cells in the routed netlist   18 of 18
Flow wall time                           3,917 s
Measured by                              ``make pnr``
======================================== =================================

Global placement took 19.7 minutes, the clock tree stage 11.5, global route
5.1 and detailed routing 6.5, which peaked at 13.1 GB, the most of any stage.
The machine ran the CI script and three gate-level tests at the same time.
An earlier plain ``make pnr`` of the same RTL and layout settings wrote a
routed netlist identical byte for byte, in a flow of 2,540 s.

The layout before the present slew repair settings (drivers of unit outputs
on ports of the block held, no slew or capacitance margin) met every timing
target as well, by +187.95 ps of setup and +14.36 ps of hold, but left 95
pins over the slew limit, up to 739 ps against 320 ps on the DMA's AXI
address outputs, and 2 over the capacitance limit. With a slew margin of 20%
two read-address nets of the warp's macro arrays were still 14 and 23 ps
over the limit after detailed routing, so the margin is 35%.

2.3 Worst Paths
---------------

The table below gives the worst path of each check and corner, from the
final reports (``6_setup_WC.rpt`` and the three others) of the run of
section 2.2.

===== ====== ========== ================================================== ==================================================================================
Check Corner Slack      Start point                                        End point
===== ====== ========== ================================================== ==================================================================================
setup WC     +177.60 ps ``i_rst_n``                                        ``o_apb_prdata[9]``
setup BC     +379.19 ps ``i_rst_n``                                        ``o_m_axi_awvalid``
hold  WC     +36.07 ps  ``u_seq/u_sched.desc_r[318]``                      ``u_coarse/u_load/u_in_fifo.mem_r[1][318]``
hold  BC     +3.25 ps   ``u_dma/u_rd.rd_data_r[126]``                      ``u_coarse/u_load/u_band.u_ram.g_macro.g_row[0].g_col[1].g_64x64.u_macro``
===== ====== ========== ================================================== ==================================================================================

The five worst setup paths at WC are the reset's paths from port to port to
the APB read data, which is held at zero while the reset is low. At BC the
reset's paths to ``o_m_axi_awvalid``, ``o_m_axi_wvalid`` and
``o_s_axis_tready`` come first. Every port delay is taken from the clock pin
of ``u_regs.slverr_r`` (section 2.1). On the worst path at WC the clock
reaches that pin 700.0 ps after ``i_clk`` at the launch edge and 673.8 ps
after it at the capture edge, so the input's data leaves 700.0 ps late and
the output's is required 673.8 ps late, as the far side's clock tree would
take them. The worst hold path at BC ends at the data input of a RAM macro
of the coarse estimator's band, whose single-corner view gives the same hold
time at both corners.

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

The table below gives the result of each module of the synthesized netlist
(``make equiv``) and of the routed netlist of section 2.2 (the equivalence
step of the ``make pnr`` of that section), each module against the same
reference, with a budget of 4,800 s and 5 GB a job. Both ran two jobs at a
time on one thread each (``EQ_JOBS`` and ``EQ_THREADS``), on this RTL. The
two SAD arrays and ``vtnr_input`` ran with hints, whose synthesis is left
out of the wall times. The machine ran other jobs at the same time, so the
wall times vary with its load.

============================== ======= =========== ======= ============ ========== =======
Module                         Cells   Synthesized Time    Routed cells Routed     Time
============================== ======= =========== ======= ============ ========== =======
``vtnr_cache``                 210,532 equivalent  177 s   225,537      equivalent 113 s
``vtnr_composer_refine``       197,418 equivalent  281 s   208,411      equivalent 228 s
``vtnr_fine``                  113,636 equivalent  73 s    126,946      equivalent 59 s
``vtnr_coarse_search``         48,026  equivalent  83 s    50,581       equivalent 146 s
``vtnr_sad_array`` (fine)      45,989  equivalent  72 s    48,013       equivalent 96 s
``vtnr_sad_array`` (refine)    45,949  equivalent  80 s    48,612       equivalent 109 s
``vtnr_coarse_select``         36,254  equivalent  24 s    38,545       equivalent 24 s
``vtnr_warp``                  30,894  equivalent  44 s    40,540       equivalent 53 s
``vtnr_coarse_load``           29,002  equivalent  18 s    33,665       equivalent 14 s
``vtnr_input_dec``             22,912  equivalent  13 s    24,111       equivalent 11 s
``vtnr_input_bsum``            17,714  equivalent  15 s    18,464       equivalent 10 s
``vtnr_filter``                17,677  equivalent  190 s   19,032       equivalent 142 s
``vtnr_dma``                   17,326  equivalent  16 s    22,720       equivalent 13 s
``vtnr_seq``                   14,758  equivalent  12 s    16,526       equivalent 7 s
``vtnr_composer_load``         11,366  equivalent  6 s     12,406       equivalent 5 s
``vtnr_spatial``               10,691  equivalent  16 s    11,958       equivalent 12 s
``vtnr_composer``              10,446  equivalent  10 s    13,963       equivalent 6 s
``vtnr_coarse_result``         10,026  equivalent  8 s     10,705       equivalent 5 s
``vtnr_field_join``            9,873   equivalent  5 s     10,483       equivalent 5 s
``vtnr_stats``                 8,786   equivalent  11 s    9,124        equivalent 8 s
``vtnr_confidence``            8,578   equivalent  4 s     9,918        equivalent 4 s
``vtnr_input``                 8,112   equivalent  14 s    8,775        equivalent 11 s
``vtnr_field_writer``          6,296   equivalent  4 s     7,183        equivalent 3 s
``vtnr_writeout``              6,261   equivalent  11 s    7,123        equivalent 12 s
``vtnr_emitter``               5,875   equivalent  6 s     6,141        equivalent 6 s
``vtnr_coarse_surface``        5,573   equivalent  2 s     5,952        equivalent 2 s
``vtnr_composer_front``        4,442   equivalent  4 s     4,810        equivalent 4 s
``vtnr_composer_band``         3,199   equivalent  2 s     4,115        equivalent 2 s
``vtnr_linebuf``               3,107   equivalent  6 s     3,957        equivalent 5 s
``vtnr_coarse``                2,507   equivalent  2 s     2,860        equivalent 2 s
``vtnr_regs``                  1,466   equivalent  2 s     1,586        equivalent 1 s
``vtnr_input_slice``           169     equivalent  2 s     182          equivalent 1 s
``vtnr_top``                   20      equivalent  2 s     6,908        equivalent 1 s
============================== ======= =========== ======= ============ ========== =======

Every module of both netlists is proved, the six of ``vtnr_coarse`` and the
four of ``vtnr_input`` among them. Before the routed netlist was proved, 26
nets without a driver were connected again (section 3.2). In ``vtnr_top``,
17 carry bits of the DMA's read data that the composer does not read, and 7
carry bits of the context table, each of which several units do not read.
In ``vtnr_coarse``, 2 carry bits of a descriptor's context index that the
selector does not read. Every one was driven by the output of ``vtnr_dma``,
``vtnr_seq`` or ``vtnr_coarse_load`` in the netlist that was laid out.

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
run by ``make gate`` on the routed netlist of section 2.2 (``GATE_NETLIST``),
and ``top_smoke``, run by the gate-level step of that ``make pnr`` on the
synthesized netlist. The three were run on the routed netlist of the earlier
plain ``make pnr`` of section 2.2, which is identical to it byte for byte.
Each test ran in a call of its own on one thread, on a machine that ran
other jobs at the same time.

=============================== =========== ====== ============================== ========= ==========
Test                            Netlist     Result Figures                        Edges     Wall time
                                                                                  checked
=============================== =========== ====== ============================== ========= ==========
``top_motion_accuracy_b16``     routed      pass   128x96, 11 frames, 98.6% of    145,351   4,298 s
                                                   350 blocks within a quarter
                                                   pixel (target 95%)
``top_random_s11``              routed      pass   232x72 and 107x73, filter on,  145,801   3,040 s
                                                   8 frames
``top_motion_read_error_b16``   routed      pass   96x96, read errors in frames   122,642   3,460 s
                                                   5 to 7, 9 frames
``top_smoke``                   synthesized pass   64x64, 5 frames                38,238    390 s
=============================== =========== ====== ============================== ========= ==========

Every frame of every test matched the reference model, and the check of
section 4.1 found every control output known at every edge after reset, in
all four tests. ``top_motion_accuracy_b16`` was not run on the synthesized
netlist.

5 Known Issues and Limits
=========================

The list below gives the open issues and limits of these targets.

* ``vtnr_input`` is proved with hints (section 3.1). Without them its job
  gave a proof or no answer depending on the netlist and on the threads of
  the job.
* The routed netlist is proved with 26 connections to unit input bits that
  no cell reads restored first, 24 in ``vtnr_top`` and 2 in ``vtnr_coarse``
  (sections 3.2 and 3.3). The router writes these nets without a driver,
  and the proof covers the netlist with them connected as in the netlist
  that was laid out. They exist because units take whole buses of which they
  read a part, mostly the context table.
* The placer keeps none of its timing repairs and timing repair copies no
  gate (section 2.1), which gives up some of the timing that these repairs
  could win.
* The layout is of the reduced build. The full build (478 macros) has not
  been laid out, and its synthesis figures are in ``doc/synthesis.rst``.
* The worst setup paths are the reset's paths to the APB read data, the
  valid outputs and ``o_s_axis_tready``, which pass between ports under the
  20% of the period
  that the port budget leaves them (section 2.3). Such paths depend on where
  the pins are placed, and the pin placer does not keep related pins
  together. Keeping the APB pins, or the reset and the valid outputs, in one
  group at pin placement (``layout/pins.tcl``) has not been tried.
* Every port delay is taken from the clock pin of ``u_regs.slverr_r``, which
  stands for the far side's clock. Where a far flip-flop is clocked earlier
  than this pin, the hold checks of its inputs and the setup checks of its
  outputs are optimistic, and where it is clocked later, the setup checks of
  its inputs and the hold checks of its outputs.
* The drivers of constant unit port bits, and of bits that nothing outside
  the unit reads, are held through layout, so they are never sized.
* The summary does not find a net that keeps part of its wire and has lost
  the connection to one pin (section 2.1).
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
