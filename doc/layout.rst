====================================================
Villach-TNR Layout, Equivalence and Gate-Level Runs
====================================================

1 Design
========

The netlist of ``make synth-reduced`` (``VTNR_MAX_WIDTH`` and
``VTNR_MAX_HEIGHT`` of 512) is placed and routed on ASAP7 by ``make pnr``,
proved equal to its RTL by ``make equiv`` and run in the top-level
testbench by ``make gate``. The three targets are outside CI. Each fails when
a tool fails, when a report or log is missing, or when a line that it reads
cannot be parsed. The tools that run each step are named in
``tools/README.rst``.

The reduced build limits the frame size, which shrinks only the line buffer
and the decimator arrays. The estimators, the composer and the caches do not
scale with the frame, so the reduced netlist has 730,160 cells against
729,836 in the full build (``doc/synthesis.rst``). The reduced netlist is laid
out whole.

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
Input and output delay, max      1250 ps, every port but ``i_clk``
Input and output delay, min      0 ps, every port but ``i_clk``
Core utilisation at floorplan    40%
Placement density                0.55
Macro halo                       2 um by 2 um
Macros                           the macros of ``doc/synthesis.rst`` 3.1,
                                 from the platform's LEF and Liberty
================================ ==========================================

The macro Liberty files hold one corner, so they are read at both corners.
The macros have abstracts and no layout, so their GDS cells are allowed to be
empty (``GDS_ALLOW_EMPTY``).

2.2 Results
-----------

The table below gives the figures of the first complete run, read by
``layout/pnr_summary.py`` from the flow's final metrics
(``6_report.json``), the router's metrics and violation list
(``5_2_route.json``, ``5_route_drc.rpt``) and the reports of
``layout/corners.tcl``. The run used the settings of section 2.1 with a core
margin of 2 um and the default pin spacing. Its router left violations, so
the final report's extraction refused the layout and ``make pnr`` failed (see
section 5). The timing below was therefore read from the final report run
again without extraction, with parasitics estimated from the global route.
The target of every slack is 0 ps or more.

======================================== ================ ====================
Figure                                   Value            Measured by
======================================== ================ ====================
Setup worst slack, WC                    +79.11 ps        ``make pnr``,
                                                          ``6_setup_WC.rpt``
Setup worst slack, BC                    +366.84 ps       ``6_setup_BC.rpt``
Hold worst slack, WC                     +48.86 ps        ``6_hold_WC.rpt``
Hold worst slack, BC                     +4.91 ps         ``6_hold_BC.rpt``
Setup and hold total negative slack      0 ps             ``6_report.json``
Router violations (DRC)                  1,197            ``5_2_route.json``
Die area                                 446,185 um2      ``6_report.json``
Cell area, standard cells and macros     187,692 um2      ``6_report.json``
Standard-cell area                       115,316 um2      ``6_report.json``
Macro area                               72,375 um2       ``6_report.json``
Utilisation of the core                  42.6%            ``6_report.json``
Macros                                   108              ``6_report.json``
Standard cells, without fill and taps    879,193          ``6_report.json``
Hold buffers                             35,913           ``4_1_cts.json``
Clock skew, setup                        86 ps            ``6_report.json``
Wall time (3 cores)                      52 min           ``make pnr``
======================================== ================ ====================

The router's violations are spacing, end-of-line and short faults, 1,091 of
them within 50 um of the bottom edge of the die on M4 and M5 and most of the
rest near the left edge on M6. The nets involved are the port buffer nets,
so the pins were packed too closely for their wires to leave the edge. The
settings of section 2.1 now keep pins 1 um apart and the core 10 um inside the
die. The run with these settings was not complete when this page was written
(section 5).

2.3 Worst Paths
---------------

Every path meets its check, so no path fails. The table below gives the worst
path of each corner and check, from the reports of section 2.2.

===== ====== ========== ========================= =======================================
Check Corner Slack      Start point               End point
===== ====== ========== ========================= =======================================
Setup WC     +79.11 ps  ``i_m_axi_rid[3]``        ``u_dma.u_rd.rd_data_r[76]``
Setup BC     +366.84 ps ``i_rst_n``               ``o_irq``
Hold  WC     +48.86 ps  ``u_coarse.u_search``     ``u_coarse.u_search.cand_s4_r[8]``
                        ``.cand_s3_r[8]``
Hold  BC     +4.91 ps   ``i_m_axi_rdata[170]``    ``u_dma.u_rd.rd_data_r[170]``
===== ====== ========== ========================= =======================================

The clock reaches the flip-flops 640 ps to 700 ps after ``i_clk`` at the WC
corner. Because the minimum input delay is 0 ps, each input that is
registered soon after its pin must be delayed by about that much at the BC
corner, which the flow does with chains of up to 16 buffers. The AXI read
data inputs carry most of the 35,913 hold buffers.

3 Equivalence
=============

3.1 Method
----------

``make equiv`` writes a reference of the RTL with the defines of the
reduced build, in which every register and memory of the RTL is kept and
nothing is optimised. It then proves the netlist of ``make synth-reduced``
equal to it, with the inner stages that synthesis wrote
(``build/syn/reduced/stages``) as hints. The check runs on the one clock
``i_clk``. Both designs start with ``i_rst_n`` low for two cycles
(``EQ_RESET_CYCLES``), after which each power-up state of the netlist must
act as one of the RTL. The RTL's unknown values are free, so the netlist must
agree whatever value an unknown takes. The RAM macros are compared at their pins. The target
passes only when the checker proves the two equal. A difference, a refused
input, a run out of its time or memory budget, or no answer fails it.

3.2 Results
-----------

The table below gives the runs of ``make equiv`` on the reduced netlist
(730,160 cells), each on one thread. Neither proved the netlist equal to the
RTL, and neither found a difference.

===================== ========== ================ =======================================
Reset                 Budget     Result           Reason given by the checker
===================== ========== ================ =======================================
not named             3,600 s    no answer after  no relation between the registers was
                                 2,967 s          found without the reset
``i_rst_n`` low, two  1,380 s    no answer        the time budget ran out
cycles
===================== ========== ================ =======================================

The first run also needed about 10 GB of memory. The design was not checked
unit by unit, because the units are synthesized only inside the flat netlist
and a check of each would need a synthesis of its own.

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
``make synth-reduced``, with the testbench and RTL packages of the same
revision. Each ran on one thread.

=============================== ====== =================================== ==========
Test                            Result Figures                             Wall time
=============================== ====== =================================== ==========
``top_motion_accuracy_b16``     pass   96.9% of 350 textured blocks within 1,700 s
                                       a quarter pixel (limit 95%)
``top_random_s11``              pass   232x72, 8 frames                    1,926 s
``top_motion_read_error_b16``   pass   96x96, read errors from frame 5     903 s
=============================== ====== =================================== ==========

The check of section 4.1 found every control output known at every edge
after reset in all three runs (149,480, 210,530 and 141,338 edges).

5 Known Issues and Limits
=========================

The list below gives the open issues of these targets.

* ``make pnr`` fails. In its first complete run the router left 1,197
  violations, 191 of them shorts, and the final report's extraction refused
  the layout for its shorts, so no routed parasitics were extracted. The
  timing of section 2.2 uses parasitics estimated from the global route. The
  pin spacing and core margin of section 2.1 were changed for this, and the
  run with them had not finished when this page was written, so neither its
  violations nor its extracted timing are known.
* The minimum input delay of 0 ps is met only with 35,913 hold buffers,
  because the clock reaches the flip-flops 640 ps to 700 ps after the pin.
  Hold at the BC corner is met by 4.91 ps. A minimum delay that includes the
  far side's clock-to-output time, or a clock latency given for the ports,
  would describe the far side more closely and need fewer buffers.
* The macro Liberty files hold one corner, so the macros are timed alike at
  WC and BC.
* Equivalence of the netlist to the RTL is not proved (section 3).
* The gate-level runs use the synthesized netlist, not the routed one, and
  run without timing. The macro views return the RAM models' data, so they
  do not show the undefined read data that the real macros give after an
  idle cycle.
* The full build (258 macros) has not been laid out.
* The figures of this page were measured on the RTL and testbench of
  revision 789ed7f. The targets read the work tree by default, so they must
  be run again on later revisions.
