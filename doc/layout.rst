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
section 2.

=================================== ==============
Figure                              Value
=================================== ==============
Cells                               879,762
Registers                           192,709
Macros                              128
Area                                200,974.0 um2
Estimated worst slack               +359 ps
Wall time                           292 s
Measured by                         ``make equiv``
=================================== ==============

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

One run of ``make pnr`` was made on the netlist of section 1, from a clean
copy of this RTL, on 4 cores. The table below gives its figures beside those
of the last run of release 1.0, read by ``layout/pnr_summary.py`` from the
flow's final metrics and reports, with the timing taken from extracted
parasitics. The target of every slack is 0 ps or more and the target of the
router violations is 0.

======================================== ================ ================
Figure                                   This RTL         Release 1.0
======================================== ================ ================
Die area                                 535,811 um2      518,854 um2
Core area                                506,699 um2      490,041 um2
Cell area                                213,704 um2      206,057 um2
Macro area                               76,495 um2       74,623 um2
Utilisation of the core                  42.2%            42.0%
Macros                                   128              120
Hold buffers, clock tree stage           623              1,936
Hold buffers, global route stage         5,725            5,612
Setup worst slack, WC                    +19.3 ps         +150.2 ps
Setup worst slack, BC                    +311.5 ps        +371.3 ps
Hold worst slack, WC                     +48.2 ps         +46.7 ps
Hold worst slack, BC                     +9.1 ps          +13.8 ps
Setup and hold violations                0                0
Router violations                        0                0
Antenna violations                       0                0
Wall time                                2,272 s          3,405 s
Measured by                              ``make pnr``     ``make pnr``
======================================== ================ ================

After the clock tree the setup slack was -343.1 ps, on the reset's path to
``o_m_axi_wvalid``. After timing repair at global route it was still
-356.0 ps by the global route's parasitics, with 6 failing endpoints, on the
path from ``i_apb_penable`` to ``o_apb_prdata[0]``. The pin placer put
``o_apb_prdata[0]``, ``[10]`` and ``[11]`` on the right edge of the die at
about (732, 254) um, while the APB inputs and the other read data bits are
on the bottom edge between x = 300 um and 440 um. The driver of these port
bits is held and never sized (section 2.1). With the extracted parasitics of the routed wires the
path has +19.3 ps. Detailed routing took 232 s and up to 12.3 GB. The
machine ran other jobs during the run.

2.3 Worst Paths
---------------

The table below gives the worst path of each check and corner, from the
final reports (``6_setup_WC.rpt`` and the three others) of the run of this
RTL.

===== ====== ========== ======================================= ====================================================================================
Check Corner Slack      Start point                             End point
===== ====== ========== ======================================= ====================================================================================
setup WC     +19.32 ps  ``i_apb_psel``                          ``o_apb_prdata[0]``
setup BC     +311.45 ps ``i_apb_psel``                          ``o_apb_prdata[0]``
hold  WC     +48.15 ps  ``i_s_axis_tlast``                      ``u_input/u_slice/spare_r[16]``
hold  BC     +9.07 ps   ``u_writeout/u_data_fifo.rd_ptr_r[1]``  ``u_writeout/u_data_fifo.u_ram.g_macro.g_row[0].g_col[5].g_32x46.u_macro``
===== ====== ========== ======================================= ====================================================================================

The worst setup paths are port-to-port paths. The APB select runs through
the register read multiplexer to the read data, which the specification
makes valid in the access phase without a wait state. Its last gate is the
held driver of the unit's output bit, which drives the wire to the pin
(264 ps of gate delay and 80 ps of wire at WC). After the three read data
bits on the right edge (+19.3 ps to +26.4 ps), the next paths at WC are the
reset's paths to ``o_s_axis_tready`` (+66.1 ps) and ``o_m_axis_tvalid``
(+68.7 ps), which must be low in the cycle in which the reset is sampled.
In release 1.0 every path had +150.2 ps or more at WC.

2.4 Earlier Runs
----------------

Four runs of ``make pnr`` were made on the netlist of release 1.0, the first
two on 4 cores, the third on 8 and the fourth on 6. In the first, the drivers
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
``vtnr_composer_refine`` and ``vtnr_input`` (``EQ_SPLIT``) are kept as modules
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
section 1 and of the routed netlist of section 2.2, with the units split as in
section 3.1. Both were proved from a clean copy of this RTL, each module
against the same reference, two jobs at a time, each job on one thread with a
budget of 4,800 s and 3 GB (``EQ_JOBS``, ``EQ_RSS_GB``). The two SAD arrays
ran with hints, whose synthesis is left out of the wall times. The machine ran
other jobs at the same time, so the wall times vary with its load.

============================== ======= =========== ===== ============ ========== =====
Module                         Cells   Synthesized Time  Routed cells Routed     Time
============================== ======= =========== ===== ============ ========== =====
``vtnr_cache``                 209,404 equivalent  276 s 223,858      equivalent 152 s
``vtnr_composer_refine``       194,475 equivalent  422 s 208,132      equivalent 341 s
``vtnr_fine``                  111,923 equivalent  240 s 123,910      equivalent 239 s
``vtnr_coarse``                65,577  equivalent  68 s  71,175       equivalent 78 s
``vtnr_sad_array`` (fine)      42,782  equivalent  63 s  45,219       equivalent 107 s
``vtnr_sad_array`` (refine)    42,592  equivalent  55 s  45,194       equivalent 98 s
``vtnr_warp``                  30,913  equivalent  22 s  39,190       equivalent 38 s
``vtnr_input_dec``             22,810  equivalent  8 s   23,865       equivalent 14 s
``vtnr_input_bsum``            17,718  equivalent  9 s   18,391       equivalent 11 s
``vtnr_dma``                   17,343  equivalent  9 s   20,385       equivalent 15 s
``vtnr_filter``                15,435  equivalent  5 s   17,247       equivalent 9 s
``vtnr_seq``                   14,329  equivalent  5 s   15,170       equivalent 8 s
``vtnr_spatial``               10,916  equivalent  15 s  12,322       equivalent 23 s
``vtnr_composer``              10,446  equivalent  5 s   14,156       equivalent 6 s
``vtnr_field_join``            9,873   equivalent  2 s   10,403       equivalent 3 s
``vtnr_stats``                 9,152   equivalent  8 s   9,406        equivalent 11 s
``vtnr_confidence``            8,572   equivalent  4 s   10,207       equivalent 4 s
``vtnr_input``                 8,114   equivalent  11 s  8,761        equivalent 11 s
``vtnr_field_writer``          6,295   equivalent  3 s   7,054        equivalent 4 s
``vtnr_writeout``              6,251   equivalent  19 s  6,906        equivalent 24 s
``vtnr_composer_load``         6,244   equivalent  3 s   6,804        equivalent 3 s
``vtnr_emitter``               5,871   equivalent  4 s   6,221        equivalent 4 s
``vtnr_composer_front``        4,846   equivalent  4 s   5,721        equivalent 3 s
``vtnr_composer_band``         3,203   equivalent  2 s   4,331        equivalent 2 s
``vtnr_linebuf``               3,107   equivalent  6 s   4,368        equivalent 4 s
``vtnr_regs``                  1,436   equivalent  1 s   1,636        equivalent 2 s
``vtnr_input_slice``           142     equivalent  1 s   152          equivalent 1 s
``vtnr_top``                   20      equivalent  2 s   4,996        equivalent 2 s
============================== ======= =========== ===== ============ ========== =====

Every module of both netlists is proved, so ``make equiv`` passes on this
RTL, in 980 s with its synthesis, and so does ``make equiv EQ_NETLIST=...``
on the routed netlist, in 687 s. Before the proof of the routed netlist, 17
top-level nets without a driver were connected again (section 3.2). Sixteen
carry bits of the context table, each of which 4 to 10 units do not read,
and one carries bit 255 of the DMA's read data, which the composer does not
read. Every one was driven by the sequencer's or the DMA's output in the
netlist that was laid out.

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
(``GATE_NETLIST``) and on the synthesized netlist of section 1, from a clean
copy of this RTL. Each test ran in a call of its own on one thread, three at
a time on the routed netlist and two at a time on the synthesized one.

=============================== =========== ====== ============================== ========= ==========
Test                            Netlist     Result Figures                        Edges     Wall time
                                                                                  checked
=============================== =========== ====== ============================== ========= ==========
``top_motion_accuracy_b16``     routed      fail   128x96, 11 frames, 89.1% of    145,218   1,010 s
                                                   350 blocks within a quarter
                                                   pixel (target 95%)
``top_motion_accuracy_b16``     synthesized fail   as above                       145,218   773 s
``top_random_s11``              routed      pass   232x72 filter on, 64x64 off,   207,598   1,584 s
                                                   8 frames
``top_random_s11``              synthesized pass   232x72 filter on, 64x64 off,   207,598   1,131 s
                                                   8 frames
``top_motion_read_error_b16``   routed      pass   96x96, read errors in frames   122,640   929 s
                                                   5 to 7, 9 frames
``top_motion_read_error_b16``   synthesized pass   as above                       122,640   879 s
=============================== =========== ====== ============================== ========= ==========

Every frame of every test matched the reference model, and the check of
section 4.1 found every control output known at every edge after reset.
``top_motion_accuracy_b16`` misses its accuracy target on both netlists. A
run of the RTL in the same simulator, with the same seed and the reduced
build's defines, gives the same 89.1%, so the netlists act as the RTL does.
The testbench draws the spatial filter's register settings of the test in
the simulator (STRENGTH 61, THRESHOLD 37 and GAIN 0 with the filter off in
this run), and the draw also changes the test's scene. The model's own
vectors put only 312 of the 350 blocks within a quarter pixel in this run,
so the scene is harder for any design that runs it. The two-state runs of ``make test`` draw other settings, and the test is not
listed among their failures. The testbench now draws the filter's settings
from a generator of their own, and with it ``top_motion_accuracy_b16``
passes on the routed netlist (96.9%, 145,549 edges checked, 635 s). The machine ran other jobs at the same time, so
the wall times are longer than those of an idle machine.

5 Known Issues and Limits
=========================

The list below gives the open issues and limits of these targets.

* The routed netlist is proved with 17 top-level connections to unit input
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
  of this RTL three read data bits were placed on the far edge of the die,
  and their path, which missed by 356.0 ps by the global route's parasitics
  after repair, met by 19.3 ps after extraction (section 2.2). The next run
  may place them worse. Keeping the APB pins in one group at pin placement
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
* Detailed routing of the reduced netlist needs about 12 GB.
* With the testbench of the frozen RTL, ``top_motion_accuracy_b16`` fails
  its accuracy target in the four-state simulator (89.1% against 95%) on
  the synthesized and routed netlists and on the RTL alike, with every frame
  matching the model (section 4.2). The later testbench passes it on the
  routed netlist. The other two default tests were not run again with it.
* The gate-level runs are without timing. The macro views return the RAM
  models' data, so they do not show the undefined read data that the real
  macros give after an idle cycle.
* The targets read the work tree by default, so they must be run again on
  later revisions.
