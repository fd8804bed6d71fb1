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
one and is laid out whole. The table below gives the reduced netlist of the
layout run of section 2.2 that passed, written by ``make synth-reduced`` on 4
threads from a copy of the RTL (``SOURCE_ROOT``) that differs from this
build's only in assertions, which synthesis leaves out.

=================================== ==============
Figure                              Value
=================================== ==============
Cells                               795,185
Flip-flops                          174,395
Macros                              120
Total area                          186,997 um2
Macro area                          72,144 um2
Unbuffered worst slack              +139.8 ps
Unbuffered failing endpoints        0
Estimated worst slack               +62 ps
Wall time                           631 s
=================================== ==============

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

Four runs of ``make pnr`` were made on the reduced netlist, each on 4 cores.
The first two used netlists whose one-read one-write arrays were tiled from
``fakeregfile_128x64`` macros. In both the router gave up after five rounds
with 886 and 1,545 violations left, almost all on M4 within 1.5 um of the
pin edge of such a macro, between its own pins and its own supply wires.
That macro's M4 supply wires end 0.024 um from its pins, where those of
``fakeregfile_64x64`` and ``fakeregfile_32x46`` end 0.072 um from theirs, and
the macros of those two kinds routed clean. The RAM wrapper therefore no
longer uses it (``doc/synthesis.rst`` section 3.1). The third run, with the
64x64 macros, was stopped after the clock tree, because the clock tree stage
left 134.7 ps of negative slack on the path from ``i_rst_n`` straight to
``o_m_axi_rready``, a port-to-port path with 20% of the period. The ready
outputs and the interrupt now come from flip-flops (``doc/interface.rst``
section 3), and the fourth run, on that RTL, passed.

The table below gives the figures of the fourth run, read by
``layout/pnr_summary.py`` from the flow's final metrics and reports, with the
timing taken from extracted parasitics. The target of every slack is 0 ps or
more and the target of the router violations is 0.

======================================== ================
Figure                                   Fourth run
======================================== ================
Die area                                 501,561 um2
Core area                                473,215 um2
Cell area                                198,470 um2
Standard-cell area                       123,848 um2
Macro area                               74,623 um2
Utilisation of the core                  41.9%
Macros                                   120
Hold buffers, clock tree stage           151
Hold buffers, global route stage         1,014
Setup worst slack, WC                    +95.4 ps
Setup worst slack, BC                    +319.3 ps
Hold worst slack, WC                     +25.1 ps
Hold worst slack, BC                     +4.0 ps
Setup and hold violations                0
Router violations                        0
Antenna violations                       0
Clock skew, setup and hold               67.9 ps, 70.0 ps
Wall time                                2,982 s
Measured by                              ``make pnr``
======================================== ================

The router reached zero violations in its sixth round and took 4 minutes and
10.9 GB of memory. After the clock tree the setup slack was -84.9 ps, on the
paths from ``i_rst_n`` through the output gates to the AXI4 valid outputs,
and timing repair at global route brought it to +79.6 ps.

2.3 Worst Paths
---------------

The table below gives the worst path of each check and corner, from the
final reports (``6_setup_WC.rpt`` and the three others) of the fourth run.

====== ====== ============ ========================== ====================================
Check  Corner Slack        Start point                End point
====== ====== ============ ========================== ====================================
setup  WC     +95.42 ps    ``i_apb_psel``             ``o_apb_prdata[2]``
setup  BC     +319.28 ps   ``i_apb_penable``          ``o_apb_prdata[2]``
hold   WC     +25.07 ps    ``i_m_axi_rdata[178]``     ``u_dma.u_rd.rd_data_r[178]``
hold   BC     +4.00 ps     ``u_cache.rd_data_r[86]``  ``u_cache.g_ref[2]`` ...
                                                      ``g_256x256.u_macro``
====== ====== ============ ========================== ====================================

The worst setup paths run from the APB select through the register read
multiplexer to the read data port, as the specification makes the read
data valid in the access phase without a wait state.

2.4 Layout With the Units Kept
------------------------------

``make pnr PNR_UNITS=1`` lays out the netlist of ``make equiv`` (section 3)
with its modules kept (``OPENROAD_HIERARCHICAL``) and with repair told to
add no port to a module and to remove none. With the units kept, the macro
placer lines the die edges with macros, so pins are kept only off the edges
of macros closer to the die edge than the core margin. One run, on the
netlist of revision b15903a, passed with the figures below, read the same
way as those of section 2.2.

======================================== ================
Figure                                   Units kept
======================================== ================
Die area                                 513,498 um2
Cell area                                203,873 um2
Utilisation of the core                  42.1%
Hold buffers, clock tree and global      464 and 5,434
route stages
Setup worst slack, WC                    +189.3 ps
Setup worst slack, BC                    +382.3 ps
Hold worst slack, WC                     +53.6 ps
Hold worst slack, BC                     +7.3 ps
Router violations                        0
Wall time                                2,047 s
Measured by                              ``make pnr PNR_UNITS=1``
======================================== ================

The routed netlist keeps all 27 modules, but its proof fails (section 3.4).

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
netlist is not proved. The layout flow flattens the netlist it reads unless
it is told to keep the modules (section 2.4). The table below compares
the two netlists of this RTL.

========================================= ================= =================
Figure                                    Flat              Units kept
========================================= ================= =================
Cells                                     795,185           850,568
Registers                                 174,395           185,118
Area                                      186,996.9 um2     194,414.5 um2
Measured by                               ``make            ``make equiv``
                                          synth-reduced``
========================================= ================= =================

The netlist with the units kept has 7.0% more cells, 6.1% more registers and
4.0% more area, because registers and logic that are equal on both sides of a
border are no longer shared. Its layout is given in section 2.4.

3.3 Results
-----------

The table below gives the result of each module of the netlist with the
units split as in section 3.1. The netlist was written by ``make equiv`` from
a copy of revision b15903a, and its synthesis took 229 s (850,568 cells,
185,118 registers, 194,414.5 um2). Every job ran in the same ``make equiv``,
two at a time, each on one thread with a budget of 4,800 s and 3 GB. The two
SAD arrays ran with hints, and the synthesis of each array for its hints took
12 s (43,259 cells for ``vtnr_fine`` and 43,077 for ``vtnr_composer_refine``),
which the wall times below leave out. The machine ran other jobs at the same
time, so the wall times vary with its load.

============================== ========= ============ ========== ===========
Module                         Cells     Result       Wall time  Peak memory
============================== ========= ============ ========== ===========
``vtnr_cache``                 210,286   equivalent   190 s      1,868 MB
``vtnr_composer_refine``       194,846   equivalent   323 s      2,719 MB
``vtnr_fine``                  111,384   equivalent   86 s       952 MB
``vtnr_coarse``                48,517    equivalent   57 s       641 MB
``vtnr_sad_array`` (fine)      42,675    equivalent   87 s       823 MB
``vtnr_sad_array`` (refine)    42,609    equivalent   81 s       858 MB
``vtnr_warp``                  30,896    equivalent   36 s       467 MB
``vtnr_input_dec``             22,797    equivalent   15 s       383 MB
``vtnr_input_bsum``            17,714    equivalent   12 s       367 MB
``vtnr_dma``                   17,265    equivalent   14 s       370 MB
``vtnr_filter``                15,289    equivalent   6 s        243 MB
``vtnr_seq``                   13,835    equivalent   13 s       266 MB
``vtnr_composer``              9,990     equivalent   9 s        252 MB
``vtnr_field_join``            9,873     equivalent   4 s        181 MB
``vtnr_stats``                 9,093     equivalent   10 s       274 MB
``vtnr_confidence``            8,978     equivalent   5 s        209 MB
``vtnr_input``                 8,110     equivalent   53 s       329 MB
``vtnr_writeout``              6,304     equivalent   15 s       268 MB
``vtnr_field_writer``          6,295     equivalent   4 s        187 MB
``vtnr_composer_load``         6,009     equivalent   2 s        179 MB
``vtnr_emitter``               5,578     equivalent   4 s        172 MB
``vtnr_composer_front``        4,727     equivalent   5 s        194 MB
``vtnr_linebuf``               3,104     equivalent   5 s        161 MB
``vtnr_composer_band``         2,949     equivalent   1 s        121 MB
``vtnr_regs``                  1,310     equivalent   2 s        103 MB
``vtnr_input_slice``           142       equivalent   1 s        113 MB
``vtnr_top``                   19        equivalent   1 s        152 MB
============================== ========= ============ ========== ===========

Every module is proved, so ``make equiv`` passes at revision b15903a. The
whole target took about 13.5 minutes. This revision drives the AXI ready
outputs and the interrupt from flip-flops in ``vtnr_dma`` and ``vtnr_regs``,
and these are part of the proved netlist.

3.4 Routed Netlist
------------------

The routed netlist of section 2.4 was proved module by module with
``make equiv EQ_NETLIST=...``, with the settings of section 3.3. Six of the
27 modules were proved equivalent: the two SAD arrays, ``vtnr_stats``,
``vtnr_emitter``, ``vtnr_regs`` and ``vtnr_input_slice``. The checker refused
the other 21, ``vtnr_top`` among them, because an output port of the module
has no driver in the routed netlist. Where a unit drives several output bits
from one net (for example the constant and repeated address bits of
``o_rd_req`` in ``vtnr_coarse``), layout removed the buffers behind those
bits, connected the loads in the next unit to the one remaining net and left
the other port bits unconnected. The routed design keeps its function
across the border, but each unit alone no longer drives all of its ports, so
no unit-by-unit proof of it can pass. The routed netlist is therefore not
proved.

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
section 1, the one that was laid out, each on one thread. The first two ran
in one call of the target and the third in a second call (``GATE_TESTS``).

=============================== ====== ============================ ========= ==========
Test                            Result Figures                      Edges     Wall time
                                                                    checked
=============================== ====== ============================ ========= ==========
``top_random_s11``              pass   232x72, 8 frames             210,533   1,550 s
``top_motion_read_error_b16``   pass   96x96, read errors in frames 122,929   586 s
                                       5 to 7, 9 frames
``top_motion_accuracy_b16``     pass   96.9% of 350 textured blocks 145,644   685 s
                                       within a quarter pixel
                                       (limit 95%), 11 frames
=============================== ====== ============================ ========= ==========

In all three runs the check of section 4.1 found every control output known at
every edge after reset. The machine ran other jobs at the same time, so the
wall times are longer than those of an idle machine.

5 Known Issues and Limits
=========================

The list below gives the open issues and limits of these targets.

* The routed netlist is not proved equal to the RTL. ``make equiv`` proves
  every module of a netlist of the same RTL synthesized with the units kept
  (section 3.3). That netlist also routes (section 2.4), but layout moves
  repeated output bits across unit borders, so only 6 of the 27 modules of
  the routed netlist are proved (section 3.4). Keeping a buffer behind every
  port of a unit during layout has not been tried.
* The layout is of the reduced build. The full build (414 macros) has not
  been laid out, and its synthesis figures are in ``doc/synthesis.rst``.
* The worst setup paths are combinational paths between ports: the APB read
  data from the select and enable inputs (+95.4 ps) and the AXI4 valid
  outputs from ``i_rst_n`` through their output gates. The second kind
  missed by 84.9 ps after the clock tree of the fourth run and was recovered
  at global route. Both depend on where the pins are placed.
* The minimum port delays are taken from the clock pin of
  ``u_regs.slverr_r``, which stands for the far side's clock. A port whose
  far flip-flop is clocked earlier than this pin is checked optimistically
  for hold. The maximum delays are given from ``i_clk``, so input paths are
  timed with the insertion delay (about 530 ps to 580 ps at WC) as extra
  margin and output paths without it.
* ``layout/pins.tcl`` keeps pins off edges that face a macro within 25 um.
* The macro Liberty files hold one corner, so the macros are timed alike at
  WC and BC.
* Detailed routing of the reduced netlist needs about 11 GB.
* The gate-level runs use the synthesized netlist, not the routed one, and
  run without timing. The macro views return the RAM models' data, so they
  do not show the undefined read data that the real macros give after an
  idle cycle.
* The targets read the work tree by default, so they must be run again on
  later revisions.
