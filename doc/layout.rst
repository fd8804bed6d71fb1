====================================================
Villach-TNR Layout, Equivalence and Gate-Level Runs
====================================================

1 Design
========

``make equiv`` synthesizes the reduced build (``VTNR_MAX_WIDTH`` and
``VTNR_MAX_HEIGHT`` of 512) with every unit of ``vtnr_top`` kept as a module
and proves that netlist equal to the RTL unit by unit (section 3). ``make
pnr`` places and routes the same netlist on ASAP7 with the units still kept
(section 2), ``make equiv EQ_NETLIST=...`` proves the routed netlist in the
same way, and ``make gate`` runs top-level tests on the synthesized netlist
or, with ``GATE_NETLIST``, on the routed one (section 4). The targets are outside CI. Each fails when a tool fails, when a
report or log is missing, or when a line that it reads cannot be parsed. The
tools that run each step are named in ``tools/README.rst``.

The reduced build limits the frame size, which shrinks only the line buffer,
the spatial filter's line store and the decimator arrays. The estimators, the composer and the caches do not
scale with the frame, so the reduced netlist is almost as large as the full
one and is laid out whole. The table below gives the netlist of this RTL
written by ``make equiv`` on 3 threads, which is the one laid out in
section 2. The column headed This RTL gives the RTL before the sequencer's
and the median unit's timing paths were restructured, and every run of this
document must be made again on the present RTL.

=================================== ================= =================
Figure                              This RTL          Release 1.1
=================================== ================= =================
Cells                               958,164           879,762
Registers                           208,613           192,709
Macros                              128               128
Area                                212,737.1 um2     200,974.0 um2
Estimated worst slack               -1 ps             +359 ps
Unbuffered worst slack              -490.2 ps         (not recorded)
Wall time                           621 s             292 s
Measured by                         ``make equiv``    ``make equiv``
=================================== ================= =================

The estimate of this netlist and its unbuffered timing both give their
latest path inside the sequencer, from ``frame_count_r`` to
``list_len_r``. Layout met it (section 2.2). The flat netlist of ``make
synth-reduced`` of this RTL is described in ``doc/synthesis.rst`` section
4.1.

The targets read the RTL in ``rtl/`` of the work tree. ``SOURCE_ROOT=DIR``
makes ``make equiv``, ``make synth-reduced`` and ``make gate`` read
``DIR/rtl`` and ``DIR/dv`` instead, so that a copy of a revision can be
checked while the work tree changes.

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
of constant bits and of bits that no logic outside the unit reads stay held
to the end, because repair otherwise disconnects such a port.

A repair that copies the driver of a unit output, or splits the loads of its
net, places the new cell inside the driver's unit and, having no new port,
leaves the loads on the old side without a driver at the top level. The
placer therefore keeps none of its timing repairs (``GPL_KEEP_OVERFLOW`` of
0) and timing repair copies no gate (``SKIP_GATE_CLONING``). Splits by the
repair of slew and capacitance still happen. In the fourth run of section 2.2
the only loads that they dropped were unit input bits that no cell reads,
which hold no place on a routed net (section 3.3). The files of the layout are listed in the table below.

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
Input and output delay, max      1250 ps after ``i_clk``, every port but
                                 ``i_clk``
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
                                 widened by 5 um, and 25 um in the flat
                                 layout
Repair margins                   20 ps setup, 5 ps hold
Placer repairs kept              none
Gate copies in timing repair     none
Macros                           the macros of ``doc/synthesis.rst`` 3.1,
                                 from the platform's LEF and Liberty, without
                                 ``fakeregfile_128x64``
================================ ==========================================

The far side of every port is taken to be clocked through a tree with the
same insertion delay as the block's own. The minimum delays are therefore
given from the clock pin of one flip-flop of the block, whose arrival holds
the insertion delay of each corner, and not from ``i_clk``. The input value
is the clock-to-output time of the far flip-flop, just under that of the
fastest flip-flop of the library at the BC corner (32 ps). The far hold
time is the largest of the library's flip-flops at the BC corner. The
maximum delays are still given from ``i_clk``, so an input path gains the
insertion delay and an output path loses it.

The macro Liberty files hold one corner, so they are read at both corners.
The macros have abstracts and no layout, so their GDS cells are allowed to be
empty (``GDS_ALLOW_EMPTY``).

``layout/pnr_summary.py`` fails the target when a figure is missing, when the
final timing was not taken from extracted parasitics, when a worst slack of
either corner is negative, or when the router left a violation. A run that
stopped can be continued from its last finished stage with
``make pnr PNR_RESUME=1``.

2.2 Results
-----------

One run of ``make pnr`` was made on the netlist of section 1, in the work
tree of this RTL, on 3 cores. The table below gives its figures beside those
of release 1.1, read by ``layout/pnr_summary.py`` from the flow's final
metrics and reports, with the timing taken from extracted parasitics. The
target of every slack is 0 ps or more and the target of the router
violations is 0.

======================================== ================ ================
Figure                                   This RTL         Release 1.1
======================================== ================ ================
Die area                                 565,811 um2      535,811 um2
Core area                                535,701 um2      506,699 um2
Cell area                                225,975 um2      213,704 um2
Macro area                               76,495 um2       76,495 um2
Utilisation of the core                  42.2%            42.2%
Macros                                   128              128
Port bits                                840              837
Hold buffers, clock tree stage           1,026            623
Hold buffers, global route stage         4,725            5,725
Setup worst slack, WC                    +197.5 ps        +19.3 ps
Setup worst slack, BC                    +374.2 ps        +311.5 ps
Hold worst slack, WC                     +41.1 ps         +48.2 ps
Hold worst slack, BC                     +6.3 ps          +9.1 ps
Setup and hold violations                0                0
Router violations                        0                0
Antenna violations                       0                0
Cores                                    3                4
Wall time                                1,830 s and      2,272 s
                                         3,271 s
Measured by                              ``make pnr``     ``make pnr``
======================================== ================ ================

The first call of ``make pnr`` was ended in global placement by the kernel's
out-of-memory killer after 1,830 s, while other jobs held most of the
machine's 23 GB. The call ``make pnr PNR_RESUME=1`` then ran global placement
again and finished the flow in 3,271 s. Its stages took 18.0 minutes in
global placement, 11.1 in the clock tree stage, 5.3 in global route and 5.9
in detailed routing, which peaked at 12.9 GB.

After the clock tree the setup slack was -352.2 ps, on the reset's path to
``o_m_axi_wvalid``. After timing repair at global route it was +126.4 ps by
the global route's parasitics, with no failing endpoint, and +197.5 ps with
the extracted parasitics of the routed wires.

2.3 Worst Paths
---------------

The table below gives the worst path of each check and corner, from the
final reports (``6_setup_WC.rpt`` and the three others) of the run of this
RTL.

===== ====== ========== ========================================================================== ====================================================================================
Check Corner Slack      Start point                                                                End point
===== ====== ========== ========================================================================== ====================================================================================
setup WC     +197.53 ps ``i_rst_n``                                                                ``o_m_axis_tvalid``
setup BC     +374.20 ps ``i_rst_n``                                                                ``o_m_axis_tvalid``
hold  WC     +41.05 ps  ``u_coarse/u_select.multiple_r[111]``                                      ``u_coarse/u_select.multiple_s2_r[111]``
hold  BC     +6.32 ps   ``u_cache/g_ref[1].u_ref_cache.g_port[1].u_port.rsp_r[203]``               ``u_warp/g_window[1].u_odd.g_macro.g_row[0].g_col[4].g_32x46.u_macro``
===== ====== ========== ========================================================================== ====================================================================================

The five worst setup paths of each corner are the reset's paths to the valid
outputs and ``o_s_axis_tready``, which must be low in the cycle in which the
reset is sampled. At WC they are followed by ``o_s_axis_tready``
(+248.1 ps), ``o_m_axi_arvalid`` (+271.9 ps), ``o_m_axi_awvalid``
(+280.4 ps) and ``o_m_axi_wvalid`` (+281.9 ps). Every path between
registers therefore has +197.5 ps or more at WC, the sequencer's path of
section 1 among them. In release 1.1 the worst setup path ran from
``i_apb_psel`` to ``o_apb_prdata[0]`` (+19.3 ps at WC), through three read
data bits that the pin placer had put on the far edge of the die. In this
run the APB read data paths are not among the five worst of either corner.

2.4 Earlier Runs
----------------

The run of release 1.1 is given in sections 2.2 and 2.3. Four runs of
``make pnr`` were made on the netlist of release 1.0, the first two on 4
cores, the third on 8 and the fourth on 6. In the first, the drivers
of constant port bits were released after the floorplan like the others, and
repair removed one of them (bit 260 of the decimator's current-line output,
which no unit reads). The second run keeps those drivers, but released those
of bits that no logic outside their unit reads, and one such bit lost its
connection. The third run holds both kinds, and one net of its routed
netlist still had loads and no driver. A repeat of the third run, stopped
after placement, showed why: the placer kept its timing repairs and copied the
drivers of six bits of the context table inside the sequencer, which left
loads of each without a driver at the top level. The fourth run keeps no
placer repair and copies no gate (section 2.1), and its routed netlist was
proved.

Four earlier runs laid out the flat netlist of ``make synth-reduced``
(``make pnr PNR_UNITS=1`` was then the units-kept mode, now the default). The
first two used netlists whose one-read one-write arrays were tiled from
``fakeregfile_128x64`` macros, and in both the router gave up with 886 and
1,545 violations left, almost all on M4 within 1.5 um of the pin edge of such
a macro. That macro's M4 supply wires end 0.024 um from its pins, where those
of ``fakeregfile_64x64`` and ``fakeregfile_32x46`` end 0.072 um from theirs,
so the RAM wrapper no longer uses it (``doc/synthesis.rst`` section 3.1). The
third run was stopped after the clock tree, which left -134.7 ps on the
port-to-port path from ``i_rst_n`` to ``o_m_axi_rready``, and the ready
outputs and the interrupt now come from flip-flops. The fourth run, on the
RTL before the changes of this revision, passed (+95.4 ps setup at WC,
+4.0 ps hold at BC, no router violation), but its flat netlist could not be
proved (section 3.1). A units-kept run of that RTL also passed, but layout
left unit port bits undriven, so only 6 of its 27 modules were proved.

3 Equivalence
=============

3.1 Method
----------

The flat netlist of ``make synth-reduced`` is too large to be proved in one
piece. Two checks of it against the RTL (730,160 cells at revision 789ed7f,
with budgets of 3,600 s and 1,380 s and about 10 GB of memory) ended without
an answer and without a difference. ``make equiv`` therefore proves the
design unit by unit.

The target first synthesizes the reduced build again, with the script,
libraries, constraints and settings of ``make synth-reduced`` and one change.
Every child of ``vtnr_top`` and the children of ``vtnr_composer``,
``vtnr_composer_refine``, ``vtnr_input`` and ``vtnr_coarse`` (``EQ_SPLIT``)
are kept as modules
with the names and ports of their sources, and no logic is optimised across
their borders. These three units are split further because, as whole units,
they gave no answer within budgets of 1,800 s (``vtnr_composer``) and
4,800 s. The FIFO wrapper appears with many parameter sets and stays inside
its parents (``EQ_INLINE``). The SAD array is kept in both
``vtnr_composer_refine`` and ``vtnr_fine``, with different tag widths, and
is proved once for each. A unit kept with several parameter sets gets a
suffixed module name in the netlist, and its reference is written with the
parameters of the instance that the parent's netlist names.

The two SAD arrays are proved with hints (``EQ_HINT_UNITS``). Before its job
starts, each array is synthesized again on its own with the tag width of its
instance, the cell choice and design rules of the reduced build and a
constraint on the clock alone, and the intermediate stages of that run are
given to the checker. The hints only guide the search, and the job still
passes only on a proof. Without them neither array gave an answer within
3,360 s.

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

The routed netlist can hold top-level nets with loads and no driver, where a
repair split the loads of a unit output (section 2.1). Before the routed
netlist is proved, ``tools/equiv_unread.py`` connects each such net to the
net that now carries the unit output, or top-level input, that drove it in
the netlist that was laid out (``EQ_LAID_OUT``, by default the one of
``make equiv`` in the same build folder). It does so only where every load of
the net is a unit input bit that no cell of its unit reads, directly or
through a child module, and fails the target for any other net without a
driver. No cell sees a changed value, and no wire of the layout changes,
because these pins have no cell behind them. Every restored net is printed. The flat netlist of
``make synth-reduced`` is not laid out by default and is not proved. The
kept borders give the units netlist about 7% more cells and 4% more area than
the flat one, because registers and logic that are equal on both sides of a
border are no longer shared.

3.3 Results
-----------

The table below gives the result of each module of the synthesized netlist of
section 1 and of the routed netlist of section 2.2. That netlist was
synthesized with ``vtnr_coarse`` kept whole, before it was added to
``EQ_SPLIT``. Both netlists were proved in the work tree of this RTL, each
module against the same reference, each job on one thread with a budget of
4,800 s and 5 GB. The synthesized netlist ran two jobs at a time
(``EQ_JOBS``). The routed netlist ran in three calls of ``make equiv
EQ_NETLIST=...`` with ``EQ_ONLY``, one job at a time in two calls and two in
the third, with the jobs of ``vtnr_coarse`` left out. The two SAD arrays ran
with hints, whose synthesis is left out of the wall times. The machine ran
other jobs at the same time, so the wall times vary with its load.

============================== ======= =========== ======= ============ ========== =======
Module                         Cells   Synthesized Time    Routed cells Routed     Time
============================== ======= =========== ======= ============ ========== =======
``vtnr_cache``                 210,532 equivalent  274 s   224,359      equivalent 213 s
``vtnr_composer_refine``       197,418 equivalent  483 s   213,575      equivalent 674 s
``vtnr_coarse``                124,294 no answer   2,792 s              not run
``vtnr_fine``                  113,636 equivalent  160 s   126,026      equivalent 150 s
``vtnr_sad_array`` (fine)      45,989  equivalent  211 s   48,144       equivalent 156 s
``vtnr_sad_array`` (refine)    45,949  equivalent  283 s   48,600       equivalent 186 s
``vtnr_warp``                  31,245  equivalent  72 s    39,465       equivalent 67 s
``vtnr_input_dec``             22,912  equivalent  34 s    23,798       equivalent 24 s
``vtnr_filter``                17,741  equivalent  24 s    19,007       equivalent 18 s
``vtnr_input_bsum``            17,714  equivalent  16 s    18,374       equivalent 25 s
``vtnr_dma``                   17,333  equivalent  37 s    19,246       equivalent 34 s
``vtnr_seq``                   14,738  equivalent  23 s    15,654       equivalent 15 s
``vtnr_composer_load``         11,366  equivalent  18 s    12,429       equivalent 9 s
``vtnr_spatial``               10,691  equivalent  31 s    12,090       equivalent 22 s
``vtnr_composer``              10,446  equivalent  21 s    13,112       equivalent 9 s
``vtnr_field_join``            9,873   equivalent  13 s    10,436       equivalent 8 s
``vtnr_stats``                 8,786   equivalent  35 s    9,069        equivalent 33 s
``vtnr_confidence``            8,578   equivalent  15 s    9,526        equivalent 8 s
``vtnr_input``                 8,114   equivalent  106 s   8,691        no answer  2,027 s
``vtnr_field_writer``          6,296   equivalent  10 s    7,088        equivalent 7 s
``vtnr_writeout``              6,261   equivalent  36 s    6,902        equivalent 28 s
``vtnr_emitter``               5,875   equivalent  13 s    6,191        equivalent 8 s
``vtnr_composer_front``        4,442   equivalent  6 s     4,799        equivalent 6 s
``vtnr_composer_band``         3,199   equivalent  3 s     4,142        equivalent 3 s
``vtnr_linebuf``               3,107   equivalent  8 s     3,978        equivalent 10 s
``vtnr_regs``                  1,467   equivalent  3 s     1,568        equivalent 2 s
``vtnr_input_slice``           169     equivalent  2 s     192          equivalent 2 s
``vtnr_top``                   20      equivalent  2 s     4,574        equivalent 3 s
============================== ======= =========== ======= ============ ========== =======

``vtnr_coarse`` gave no answer as one unit. Its job was stopped after 2,792 s
to free memory for the layout, and a second job with hints of its own
(``EQ_HINT_UNITS``) gave no answer in 3,139 s and was stopped as well, so
``make equiv`` fails on this netlist with 27 of 28 modules proved. On the
routed netlist 26 modules are proved. The job of ``vtnr_input`` gave no answer
in 2,027 s, where the synthesized one took 106 s, and was then stopped. Before
the proof of the routed netlist, 37 top-level nets without a driver were
connected again (section 3.2). Every one carries a bit of the context table
that 9 or 10 units do not read, and every one was driven by the sequencer's
output in the netlist that was laid out.

The reduced build was then synthesized again with ``vtnr_coarse`` in
``EQ_SPLIT`` (``make equiv EQ_SPLIT=...``), and the six modules of the coarse
estimator in that netlist were proved, two jobs at a time. The table below
gives them. This netlist has not been laid out, and its other modules were
not proved, apart from ``vtnr_top``.

============================== ======= =========== =======
Module                         Cells   Result      Time
============================== ======= =========== =======
``vtnr_coarse_search``         48,026  equivalent  200 s
``vtnr_coarse_select``         36,254  equivalent  58 s
``vtnr_coarse_load``           29,002  equivalent  45 s
``vtnr_coarse_result``         10,026  equivalent  15 s
``vtnr_coarse_surface``        5,573   equivalent  4 s
``vtnr_coarse``                2,507   equivalent  4 s
============================== ======= =========== =======

In release 1.1 every module of both netlists was proved (28 of 28), after 17
top-level nets of the routed netlist were connected again. Sixteen carried
bits of the context table and one bit 255 of the DMA's read data.

In release 1.0 the routed netlist was proved after 24 top-level nets without
a driver were connected again (section 3.2). Four carried bits 50, 54, 55 and
63 of the DMA's read data, which the composer does not read, and twenty
carried bits of the context table, each of which four to nine units do not
read.

Three earlier runs of release 1.0 were refused for ``vtnr_top``, and two
of them for units as well. In the first, bit 260 of the decimator's current-line output
had lost its tie and buffer, so ``vtnr_input_dec``, ``vtnr_input`` and
``vtnr_top`` were refused (24 of 27 proved). In the second, the output
``o_commit_refused`` of ``vtnr_seq`` had no driver. Its only reader outside
the unit is an assertion of ``vtnr_regs``, which synthesis leaves out, and
after its driver was released at the end of the floorplan, repair
disconnected the port (25 of 27). In the third, a net that feeds four units
had no driver (26 of 27), and the repeat of that run described in section 2.2
traced such nets to the placer's copies of context-table drivers. The drivers of section 2.1 that stay held, and the settings that
keep the placer's repairs and gate copies out, come from these runs.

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
(``GATE_NETLIST``) in the work tree of this RTL, and ``top_smoke``, run on
the synthesized netlist of section 1 to try the target before layout ended.
Each test ran in a call of its own on one thread, the three routed tests at
the same time.

=============================== =========== ====== ============================== ========= ==========
Test                            Netlist     Result Figures                        Edges     Wall time
                                                                                  checked
=============================== =========== ====== ============================== ========= ==========
``top_motion_accuracy_b16``     routed      fail   128x96, 11 frames, 87.1% of    145,347   2,027 s
                                                   350 blocks within a quarter
                                                   pixel (target 95%)
``top_random_s11``              routed      pass   232x72 and 107x73, filter on,  145,801   2,145 s
                                                   8 frames
``top_motion_read_error_b16``   routed      pass   96x96, read errors in frames   122,642   1,472 s
                                                   5 to 7, 9 frames
``top_smoke``                   synthesized pass   64x64, 5 frames                38,238    456 s
=============================== =========== ====== ============================== ========= ==========

Every frame of every test matched the reference model, and the check of
section 4.1 found every control output known at every edge after reset.
``top_motion_accuracy_b16`` misses only its accuracy target. A run of the RTL
in the same simulator, with the same seed and the reduced build's defines,
gives the same 87.1% with all 11 frames matching the model, so the netlist
acts as the RTL does. In that run the model's own vectors put 305 of the 350
blocks within a quarter pixel. The test was not run on the synthesized
netlist.

In release 1.1 the three default tests passed on the routed netlist, with
``top_motion_accuracy_b16`` at 96.9%.

5 Known Issues and Limits
=========================

The list below gives the open issues and limits of these targets.

* ``vtnr_coarse`` is not proved on the netlist that was laid out, nor on the
  routed one, because as one unit it gave no answer (section 3.3). Its six
  modules were proved in a netlist synthesized with it in ``EQ_SPLIT``, which
  has not been laid out. The next layout must be of such a netlist.
* ``vtnr_input`` is not proved on the routed netlist. Its job gave no answer
  in 2,027 s and was stopped, where the synthesized module was proved in
  106 s (section 3.3). In release 1.1 both took 11 s.
* The routed netlist is proved with 37 top-level connections to unit input
  bits that no cell reads restored first (sections 3.2 and 3.3). The router
  writes these nets without a driver, and the proof covers the netlist with
  them connected as in the netlist that was laid out.
* The placer keeps none of its timing repairs and timing repair copies no
  gate (section 2.1), which gives up some of the timing that these repairs
  could win.
* The layout is of the reduced build. The full build (478 macros) has not
  been laid out, and its synthesis figures are in ``doc/synthesis.rst``.
* The worst setup paths are combinational paths between ports, the APB read
  data from the select and enable inputs, and the reset's paths to the
  valid outputs and ``o_s_axis_tready``. They depend on where the pins are
  placed, and the pin placer does not keep the APB pins together. In the run
  of release 1.1 three read data bits were placed on the far edge of the
  die, and their path, which missed by 356.0 ps by the global route's
  parasitics after repair, met by 19.3 ps after extraction. In the run of
  this RTL the reset's path to ``o_m_axis_tvalid`` is the worst
  (+197.5 ps at WC, section 2.3). The next run may place the pins worse. Keeping the APB pins in one group at pin placement
  (``layout/pins.tcl``) has not been tried.
* The minimum port delays are taken from the clock pin of
  ``u_regs.slverr_r``, which stands for the far side's clock. A port whose
  far flip-flop is clocked earlier than this pin is checked optimistically
  for hold. The maximum delays are given from ``i_clk``, so input paths are
  timed with the insertion delay (about 530 ps to 580 ps at WC) as extra
  margin and output paths without it.
* The drivers of constant unit port bits, and of bits that no logic outside
  the unit reads, are held through layout, so they are never sized.
* The macro Liberty files hold one corner, so the macros are timed alike at
  WC and BC.
* Detailed routing of the reduced netlist needs about 13 GB, and global
  placement about 9 GB. The first call of ``make pnr`` on this RTL was ended
  by the kernel's out-of-memory killer while other jobs shared the machine
  (section 2.2).
* ``top_motion_accuracy_b16`` fails its accuracy target in the four-state
  simulator (87.1% against 95%) on the routed netlist and on the RTL alike,
  with every frame matching the model (section 4.2). In release 1.1 it
  passed on the routed netlist (96.9%).
* The gate-level runs are without timing. The macro views return the RAM
  models' data, so they do not show the undefined read data that the real
  macros give after an idle cycle.
* The targets read the work tree by default, so they must be run again on
  later revisions.
