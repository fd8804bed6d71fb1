====================================================
Villach-TNR Layout, Equivalence and Gate-Level Runs
====================================================

1 Design
========

The netlist of ``make synth-reduced`` (``VTNR_MAX_WIDTH`` and
``VTNR_MAX_HEIGHT`` of 512) is placed and routed on ASAP7 by ``make pnr`` and
run in the top-level testbench by ``make gate``. ``make equiv`` proves a
netlist of the same RTL and settings, synthesized with the units of
``vtnr_top`` kept, equal to the RTL unit by unit (section 3). The three targets are outside CI. Each fails when
a tool fails, when a report or log is missing, or when a line that it reads
cannot be parsed. The tools that run each step are named in
``tools/README.rst``.

The reduced build limits the frame size, which shrinks only the line buffer
and the decimator arrays. The estimators, the composer and the caches do not
scale with the frame, so the reduced netlist is almost as large as the full
one and is laid out whole. The table below gives the two reduced netlists of
section 2.2, each written by ``make synth-reduced`` on 4 threads from a copy
of the RTL (``SOURCE_ROOT``). The second copy holds the RTL of revision
f917514, which is 8afe61b with the changed DMA pool (``vtnr_dma_pool.sv``)
and write side (``vtnr_dma_wr.sv``) and is the RTL of this build.

=================================== ============== ============================
Figure                              8afe61b        f917514
=================================== ============== ============================
Cells                               796,192        796,110
Flip-flops                          174,419        174,431
Macros                              108            108
Total area                          184,743 um2    184,777 um2
Macro area                          69,942 um2     69,942 um2
Unbuffered worst slack              -27.8 ps       +303.1 ps
Unbuffered failing endpoints        1              0
Estimated worst slack               +47.0 ps       +45.0 ps
Wall time                           405 s          308 s
=================================== ============== ============================

The failing endpoint of 8afe61b was
``u_dma.u_wr.g_split[1].u_split.addr_r[34]``, reached from the write pool's
``count_r[13]``.

The targets read the RTL in ``rtl/`` of the work tree. ``SOURCE_ROOT=DIR``
makes ``make synth-reduced``, ``make equiv`` and ``make gate`` read
``DIR/rtl`` and ``DIR/dv`` instead, so that a copy of a revision can be
checked while the work tree changes.

2 Layout
========

2.1 Flow
--------

The stock OpenROAD flow scripts take the netlist as it is and run floorplan,
macro placement, placement, clock tree, timing repair, global and detailed
routing, fill and the final report, then merge the GDS. The files of the
layout are listed in the table below.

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
                                 25 um to the die edge, widened by 5 um
Repair margins                   20 ps setup, 5 ps hold
Macros                           the macros of ``doc/synthesis.rst`` 3.1,
                                 from the platform's LEF and Liberty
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

The table below gives the two runs of ``make pnr`` on the netlists of
section 1, each on 4 cores. The first run used a macro halo of 5 um and
otherwise the settings of section 2.1, and the second used them all. Neither
run finished. In both the router gave up with violations left, and the flow
stopped after detailed routing because nets were left unrouted. No final
report was written, so ``layout/pnr_summary.py`` had nothing to read and no
extracted timing exists. The kernel stopped the first run's detailed
routing once for lack of memory on the shared machine, and that stage was
run again from the global route (``PNR_RESUME=1``).

====================== ========================== ==========================
Run                    First                      Second
====================== ========================== ==========================
Netlist                8afe61b                    f917514
Macro halo             5 um                       10 um
Wall time              3,669 s, then 1,110 s      1,810 s
                       from the global route
End                    detailed routing, 886      detailed routing, 1,545
                       violations                 violations
====================== ========================== ==========================

The figures of both runs are given in the table below, each read from the
metrics that ``make pnr`` wrote for its stage (``2_1_floorplan.json``,
``4_1_cts.json``, ``5_1_grt.json`` and ``5_2_route.json``). Slacks before
detailed routing use estimated parasitics. The target of every slack is
0 ps or more and the target of the router violations is 0.

======================================== ============== ==============
Figure                                   First run      Second run
======================================== ============== ==============
Die area                                 495,623 um2    495,712 um2
Core area                                467,548 um2    467,622 um2
Cell area at global route                195,930 um2    195,914 um2
Macro area                               72,375 um2     72,375 um2
Utilisation of the core at global route  41.9%          41.9%
Macros                                   108            108
Clock latency at the flip-flops, WC      679-700 ps     744-765 ps
Hold buffers, clock tree stage           357            328
Hold buffers, global route stage         1,689          2,182
Setup worst slack after the clock tree   +76.1 ps       -0.1 ps
Setup worst slack at global route        +169.1 ps      +144.3 ps
Hold worst slack at global route         +9.4 ps        +14.6 ps
Clock skew at global route, setup        62.7 ps        77.0 ps
Router violations                        886            1,545
======================================== ============== ==============

The minimum port delays of section 2.1 cut the hold buffers from tens of
thousands to about 2,000. The remaining figures that the target needs
(routed and extracted slack by corner, final utilisation and DRC count) were
not measured.

In both runs almost every violation lies on M4 within 1.5 um of the pin edge
of a ``fakeregfile_128x64`` macro (884 of 886 and 1,519 of 1,545), mostly
metal spacing, end-of-line and corner spacing faults. This macro has 210 M4
pins at 0.144 um pitch on one 33.6 um edge, and its M4 supply wires end
0.024 um inside that edge. In each run four to six of the twelve such macros
carried the faults, and the others routed clean. The second run gave every
pin edge at least 10.1 um of room to the next macro and still failed there,
so the room in front of the pins is not the cause. At the macro with the
most faults in that run (480), 476 faults lie between the macro's own pin
nets and its own supply wires or each other, so the faults are in the
access to the pins. The ``fakeram7_256x256`` macros have the same pin pitch
and the same distance from pins to supply wires, and they routed clean. The
router reported that its count no longer fell and stopped after five rounds
in both runs.

2.3 Worst Paths
---------------

No run reached the final report, so no routed path is known. The table below
gives the worst paths at global route, from ``5_global_route.rpt`` of each
run.

====== ====== ============ ============================= =============================
Run    Check  Slack        Start point                   End point
====== ====== ============ ============================= =============================
First  setup  +169.14 ps   ``i_rst_n``                   ``o_m_axi_bready``
First  hold   +9.38 ps     ``u_cache.g_ref[1]`` ...      ``u_warp.g_window[1]`` ...
                           ``u_port.rsp_r[67]``          ``g_32x46.u_macro``
Second setup  +144.34 ps   ``i_rst_n``                   ``o_m_axi_wvalid``
Second hold   +14.62 ps    ``u_cache.g_ref[1]`` ...      ``u_warp.g_window[1]`` ...
                           ``u_port.rsp_r[70]``          ``g_32x46.u_macro``
====== ====== ============ ============================= =============================

The worst setup paths run from ``i_rst_n`` through its buffer tree to an AXI
output, because the RTL clears the AXI valid and ready outputs with the
reset input without a register between them. Such a path has 20% of the
period (625 ps). After the clock tree of the second run it missed by 0.1 ps
(``i_rst_n`` to ``o_m_axi_arvalid``), and timing repair at global route
recovered it.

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
Every child of ``vtnr_top`` and the four children of ``vtnr_composer``
(``EQ_SPLIT``) are kept as modules with the names and ports of their sources,
and no logic is optimised across their borders. ``vtnr_composer`` is split
further because, as a single unit of 255,745 cells, it gave no answer within
a budget of 1,800 s.

Each module of this netlist is then proved against a reference of the same
module, written from the RTL with the defines of the reduced build, in which
every register and memory is kept and nothing is optimised. The units that a
module instantiates are black boxes in its reference and are compared at
their pins, as are the RAM macros. ``vtnr_top`` is proved in the same way,
with its 17 units as black boxes. Every module of the netlist is proved and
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

The netlist that is proved is the one that ``make equiv`` writes
(``syn/reduced_units/vtnr_top.v`` in the build folder). It is not the netlist
that ``make pnr`` lays out, which is the flat netlist of
``make synth-reduced``. Both are built from the same RTL with the same script
and settings, but the kept borders change the logic next to them, so the flat
netlist is not proved. The layout flow reads a hierarchical netlist as it is,
so the proved netlist could be laid out in its place. The table below compares
the two netlists at revision 8afe61b.

========================================= ================= =================
Figure                                    Flat              Units kept
========================================= ================= =================
Cells                                     796,192           838,319
Registers                                 174,419           185,122
Area                                      184,742.8 um2     191,182.9 um2
Slack, estimated layout                   +47 ps            +220 ps
Worst slack, ideal clock, before repair   -27.8 ps          -127.4 ps
Measured by                               ``make            ``make equiv``
                                          synth-reduced``
========================================= ================= =================

The netlist with the units kept has 5.3% more cells, 6.1% more registers and
3.5% more area, because registers and logic that are equal on both sides of a
border are no longer shared. It has not been laid out.

3.3 Results
-----------

The table below gives the result of each module of the netlist with the
units kept, from ``make equiv`` at revision 8afe61b with its default settings
(two jobs at a time, each on one thread with a budget of 4,800 s and 5 GB).
The synthesis of ``make equiv`` took 468 s. The machine ran other jobs at the
same time, so the wall times vary with its load.

========================= ========= ============ ========== ===========
Module                    Cells     Result       Wall time  Peak memory
========================= ========= ============ ========== ===========
``vtnr_composer_refine``  232,951   no answer    4,784 s    2,966 MB
``vtnr_cache``            210,022   equivalent   183 s      2,004 MB
``vtnr_fine``             148,821   equivalent   2,059 s    2,222 MB
``vtnr_input``            48,546    no answer    4,800 s    1,232 MB
``vtnr_coarse``           48,490    equivalent   46 s       614 MB
``vtnr_warp``             30,896    equivalent   32 s       478 MB
``vtnr_dma``              17,019    equivalent   12 s       362 MB
``vtnr_filter``           15,289    equivalent   6 s        242 MB
``vtnr_seq``              13,807    equivalent   8 s        269 MB
``vtnr_composer``         9,990     equivalent   5 s        247 MB
``vtnr_field_join``       9,873     equivalent   3 s        182 MB
``vtnr_stats``            9,093     equivalent   8 s        280 MB
``vtnr_confidence``       8,978     equivalent   4 s        209 MB
``vtnr_writeout``         6,304     equivalent   14 s       298 MB
``vtnr_field_writer``     6,289     equivalent   7 s        200 MB
``vtnr_composer_load``    6,012     equivalent   3 s        182 MB
``vtnr_emitter``          5,578     equivalent   3 s        193 MB
``vtnr_composer_front``   3,172     equivalent   8 s        193 MB
``vtnr_linebuf``          3,104     equivalent   6 s        159 MB
``vtnr_composer_band``    2,789     equivalent   2 s        115 MB
``vtnr_regs``             1,298     equivalent   1 s        127 MB
``vtnr_top``              19        equivalent   1 s        153 MB
========================= ========= ============ ========== ===========

The netlist is not proved as a whole. ``vtnr_composer_refine`` ran out of its
budget with nine compare points undecided and no difference found. The eight
that the checker names are high bits of the sums in its SAD array
(``u_sad_array.group_s3_r`` bits 146 to 150 and ``u_sad_array.tree_s4_r`` bits
19 to 21). The job of ``vtnr_input`` ran out of its budget in the same way,
so that unit is not proved either. ``make equiv`` fails while any unit is
unproved. Every other module, and ``vtnr_top`` with its 17 units as black
boxes, was proved equivalent to its RTL. ``vtnr_fine`` holds another SAD array
and was proved in 2,059 s.

4 Gate-Level Tests
==================

4.1 Method
----------

``make gate`` runs top-level tests of ``dv/tests/top.list`` on the netlist of
``make synth-reduced`` in the four-state simulator. The file list is
``dv/tb/tb.f`` with ``rtl/vtnr.f`` replaced by the RTL packages, the RAM
models ``rtl/vtnr_ram_sp_model.sv`` and ``rtl/vtnr_ram_1r1w_model.sv``, the
netlist and the platform's cell models (RVT, without timing). Each macro of
the netlist is simulated by the RAM model of its size
(``syn/vtnr_macro_models.sv``). Every flip-flop and RAM word starts unknown.
``VTNR_GATE_LEVEL`` is defined, so that the testbench can leave out monitors
that read nets inside the RTL units, which the flat netlist does not have.

``syn/vtnr_gate_check.sv`` is bound to the netlist. From the first clock edge
that samples ``i_rst_n`` low, it checks at every rising edge that every valid
and ready output, ``o_apb_pready`` and ``o_irq`` are 0 or 1, and that
``o_apb_pslverr`` is 0 or 1 while ``o_apb_pready`` is high. It prints the
number of edges checked, and a run with no edge checked fails. A test passes
when the simulator exits 0, the testbench prints ``TEST PASSED`` and no
error, and the check passes.

4.2 Results
-----------

The table below gives the tests run by ``make gate`` on the netlist of
``make synth-reduced`` at revision 8afe61b, each on one thread. The testbench
of that revision does not compile against the netlist, because
``dv/tb/tb_unit_waits.svh`` reads handshake nets between the RTL units to
count the cycles that each unit waits, and the flat netlist has no such nets.
For these runs that file was replaced by empty functions in a copy of the
revision. It only feeds the report of the throughput test, which is not among
the tests below, so no check of these tests was left out.

=============================== ====== ============================ ========= ==========
Test                            Result Figures                      Edges     Wall time
                                                                    checked
=============================== ====== ============================ ========= ==========
``top_motion_accuracy_b16``     pass   96.9% of 350 textured blocks 145,642   2,013 s
                                       within a quarter pixel
                                       (limit 95%), 11 frames
``top_motion_read_error_b16``   pass   96x96, read errors in frames 122,952   1,171 s
                                       5 to 7, 9 frames
``top_random_s11``              pass   232x72, 8 frames             210,533   1,303 s
=============================== ====== ============================ ========= ==========

In all three runs the check of section 4.1 found every control output known
at every edge after reset. The machine ran other jobs at the same
time, so the wall times are longer than those of an idle machine.

5 Known Issues and Limits
=========================

The list below gives the open issues of these targets.

* ``make pnr`` fails. In both runs of section 2.2 the router left
  violations (886 and 1,545) at the M4 pin edges of ``fakeregfile_128x64``
  macros and the flow stopped after detailed routing. No routed or extracted
  timing, final utilisation or final DRC count exists for this RTL. Wider
  room in front of the pins did not help. The pin access of this macro was
  not checked on its own, and neither another RAM macro for these arrays nor
  a change to the supply wires at its pin edge has been tried.
* Detailed routing of the reduced netlist needs about 11 GB. On the shared
  machine the kernel stopped it once for lack of memory.
* The worst setup path after the clock tree runs from ``i_rst_n`` through
  its buffer tree to an AXI valid output, with 20% of the period. It missed
  by 0.1 ps after the clock tree of the second run and was recovered at
  global route. It can fail again after extraction.
* The minimum port delays are taken from the clock pin of
  ``u_regs.slverr_r``, which stands for the far side's clock. A port whose
  far flip-flop is clocked earlier than this pin is checked optimistically
  for hold. The maximum delays are given from ``i_clk``, so input paths are
  timed with the insertion delay (680 ps to 765 ps at WC) as extra margin
  and output paths without it.
* ``layout/pins.tcl`` keeps pins off edges that face a macro within 25 um.
  In the second run it excluded 31 edge segments and left 1,039 slots for
  the 837 port bits, and the port nets measured 332,127 um (half-perimeter)
  against 137,796 um in the first run, where no macro was near an edge.
* The macro Liberty files hold one corner, so the macros are timed alike at
  WC and BC.
* Equivalence is not proved for the whole netlist. ``vtnr_composer_refine``
  and ``vtnr_input`` gave no answer within 4,800 s each, and the flat netlist
  that is laid out is not the one that is proved (section 3.2).
* The gate-level runs use the synthesized netlist, not the routed one, and
  run without timing. The macro views return the RAM models' data, so they
  do not show the undefined read data that the real macros give after an
  idle cycle.
* The full build (258 macros) has not been laid out.
* The layout figures of sections 1 and 2 were measured on revision 8afe61b
  and on the RTL of f917514, which is the RTL of this build. The figures of
  sections 3 and 4 were measured on revision 8afe61b, whose RTL differs from
  this build's in the DMA pools and the write splitters only. The gate-level
  runs replaced ``dv/tb/tb_unit_waits.svh`` by empty functions, because that
  revision's testbench reads nets between the units. The testbench now leaves
  those counters out when ``VTNR_GATE_LEVEL`` is defined, which ``make gate``
  does, and ``make gate`` has not been run since. The targets read the work
  tree by default, so they must be run again on later revisions.
