==========================
Villach-TNR Synthesis
==========================

1 Design
========

``vtnr_top`` is synthesized flat at the ASAP7 slow corner (RVT cells, SS
Liberty) against the constraints in ``syn/vtnr.sdc``, with the Liberty files of
the platform's RAM macros. The full build (``VTNR_MAX_WIDTH`` and
``VTNR_MAX_HEIGHT`` of 4096) is made by ``make synth``, and the reduced layout
build (512 by 512) by ``make synth-reduced``. Netlist, reports and a summary
(``timing_summary.txt``) are written to ``build/syn/full/`` and
``build/syn/reduced/``. Both targets are outside CI. The commands of the
synthesis tool are kept in ``tools/``.

Every register keeps the polarity of its RTL value, so that the netlist can be
checked for equivalence register by register. Assertions are ignored in
synthesis. A target fails when the tool fails, when a report is missing or
cannot be read, or when a constraint line is not applied.

2 Constraints
=============

2.1 Clock and ports
-------------------

All ports belong to ``i_clk``. Each port is taken to be registered on the far
side in the same clock domain, and the far side is given 40% of the period for
its own clock-to-output or setup time and the wires to the block. This leaves
60% of the period to the block on each side of a port and 20% for a path from
an input straight to an output. The minimum delays are 0, which checks hold as
if the far flip-flop sat at the port with no clock skew. The table below gives
the values.

==================== ============ =========================================
Constraint           Value        Ports
==================== ============ =========================================
Clock period         3125 ps      ``i_clk`` (320 MHz)
Input delay, max     1250 ps      every input but ``i_clk``
Input delay, min     0 ps         every input but ``i_clk``
Output delay, max    1250 ps      every output
Output delay, min    0 ps         every output
Driving cell         BUFx2 (RVT)  every input but ``i_clk``
Load                 4 fF         every output
==================== ============ =========================================

There are no false paths, multicycle paths or clock groups.

2.2 Reset
---------

``i_rst_n`` is synchronous and reaches only data pins, so it is timed as an
ordinary input and has no recovery or removal check. Its net is unbuffered
before placement, where its tree is built. The interface requires every valid
and ready output and ``o_irq`` to be low in the cycle in which the reset is
sampled low, so the reset also has paths straight to output ports, which fall
under the 20% feed-through budget.

3 RAM Mapping
=============

3.1 Rules
---------

``vtnr_ram_sp`` and ``vtnr_ram_1r1w`` keep the behavioural models in
simulation and lint. In synthesis an array of 4,096 bits or less stays as
flip-flops (the model), and a larger array is tiled by depth and width from
ASAP7 macros. The wrapper picks the macro with the smallest total Liberty area
over the tiles, and a smaller macro must save more than 1% of the area to win,
so that an equal fit keeps fewer and larger macros. Single-port arrays use
``fakeram7_256x256``, ``fakeram7_2048x39``, ``fakeram7_64x256``,
``fakeram7_128x64`` or ``fakeram7_256x32``, which have no write mask. A
one-read one-write array cannot be made from one-port macros, so it uses
``fakeregfile_128x64``, ``fakeregfile_64x64`` or ``fakeregfile_32x46``, which
have a read and a write port, with the write mask tied high and both port
clocks on ``i_clk``.

The read is registered inside the macro, as in the model. The row of a deep
array is decoded from the upper address bits into the chip enables, and the
row of the last read is registered to select the read data. The macro models drive
their outputs after writes and leave them undefined after idle cycles, while
the model holds the last read word, so each wrapper keeps a copy of the last
read word and returns it when the previous cycle had no read. A read and a
write of the same address in one cycle return the old word in the register
file's model, as in the wrapper's model, but this is not stated in the macro's
Liberty file.

3.2 Instances
-------------

The table below lists the arrays over 4,096 bits and the macros they map to
in the full build, read from the netlist of ``make synth``.

================================================== ============= ==================== =======
Instance                                           Words x bits  Macro                Macros
================================================== ============= ==================== =======
``u_linebuf.u_ram``                                12288 x 256   fakeram7_256x256     48
``u_cache.g_ref[*].u_ref_cache.g_bank[*].u_bank``  256 x 256     fakeram7_256x256     8
``u_input.u_dec.u_acc_ram``                        1024 x 20     fakeregfile_128x64   8
``u_input.u_dec.u_data_fifo.u_ram``                64 x 256      fakeregfile_64x64    4
``u_writeout.u_data_fifo.u_ram``                   32 x 256      fakeregfile_32x46    6
``u_field_writer.u_data_fifo.u_ram``               32 x 256      fakeregfile_32x46    6
``u_warp.u_current``                               32 x 256      fakeregfile_32x46    6
``u_warp.g_window[*].u_even``                      18 x 290      fakeregfile_32x46    24
``u_warp.g_window[*].u_odd``                       16 x 290      fakeregfile_32x46    24
``u_input.u_bsum.u_acc_ram``                       512 x 24      none, removed        0
``u_input.u_bsum.u_out.u_ram``                     1024 x 24     none, removed        0
================================================== ============= ==================== =======

The reference cache has eight banks (two in each of four references), and the
warp has four windows of one even and one odd array each. The wrapper tiles each warp window array with seven 46-bit macros, and the
seventh is removed in synthesis because none of its read bits are used. The
block-sum arrays of the input stage are removed with all their logic, because
their only reader is the coarse estimator, which is not built. They will map
to four and eight ``fakeregfile_128x64`` macros once it is. In the reduced
build the line buffer is six ``fakeram7_256x256`` macros, and the two
decimator arrays fall under 4,096 bits and stay as flip-flops.

4 Results
=========

4.1 Figures
-----------

Two slack figures are given. The estimated slack includes the buffers, clock
tree and port buffers that layout will add. The unbuffered slack is a timing
of the netlist as written, with an ideal clock and wires estimated from
fan-out, so a net that drives many macro pins has no buffer tree yet. Hold is
not timed at this step. The table below gives the figures of both builds.

================================== ================== ======================
Figure                             ``make synth``     ``make synth-reduced``
================================== ================== ======================
Cells                              729,836            730,160
Flip-flops                         149,625            153,409
Macros                             258                108
Total area                         319,005 um2        174,715 um2
Macro area                         215,058 um2        69,942 um2
Flip-flop area                     43,632 um2         44,736 um2
Other logic area                   60,315 um2         60,037 um2
Estimated worst slack              +3 ps              +11 ps
Unbuffered worst slack             -797.5 ps          -374.9 ps
Unbuffered total negative slack    -922,704 ps        -331,468 ps
Unbuffered failing endpoints       5,311              1,976
Wall time                          311 s (2 threads)  135 s (4 threads)
================================== ================== ======================

Both builds include the coarse and fine estimators and the composer, but the
two columns come from different revisions of the RTL, the reduced column
from the later one. In the reduced build the unbuffered timing fails in the
cache (1,969 endpoints, worst -374.9 ps from ``u_port.look_strip_r`` to
``u_ref_cache.tag_r``), the DMA write pool (4 endpoints, -123.4 ps to a
splitter's ``addr_r``) and the input stage (3 endpoints, -99.8 ps from ``y_r``
to ``dec_addr_r``). The reduced build has nearly as many cells as the full one, because only the line
buffer and the decimator arrays scale with the frame size, and most of the
logic and flip-flops are in the estimators, the composer and the caches. In
the full build the clock of 3125 ps is met by
the estimate with 3 ps to spare, while the unbuffered timing fails at 5,311
endpoints. The figures were read from ``summary.rpt``, ``area.rpt``,
``estimate.rpt`` and the log, and the summary that ``make synth`` prints gives
the same values.

The table below gives the worst unbuffered path of each unit that fails, as
the summary of ``make synth`` lists them.

======= ============================== ================================== =========== ==========
Unit    Start point                    End point                          Endpoints   Worst
======= ============================== ================================== =========== ==========
warp    ``seq_line_r``                 Window macro read address           28          -797.5 ps
cache   ``u_port.look_tile_row_r``     ``u_ref_cache.tag_r``               5,256       -465.8 ps
coarse  ``load_desc_r``                ``band_select_r``                   27          -116.1 ps
======= ============================== ================================== =========== ==========

The cache path runs through the lookup of both halves of the sets, which the
split between the estimator and warp ports added. These paths must be
pipelined before layout.

4.2 Paths by unit
-----------------

The table below lists the worst paths that the reports of the build without
the estimators named, with their slack. The figures of the full build were
read from the reports of
``make synth`` (``worst.rpt``, ``paths_macros.rpt`` and ``estimate.rpt``), and
those marked reduced from the same reports of ``make synth-reduced``. A slack
given as met is not listed in that report but lies above its worst figure.

=== ======= ================================== ================================== ============ ============
No  Unit    Start point                        End point                          Unbuffered   Estimated
=== ======= ================================== ================================== ============ ============
1   top     ``i_rst_n``                        ``o_m_axi_wvalid``, ``o_irq``      met          +21 ps
2   top     ``i_rst_n``                        ``o_m_axi_rready``, ``o_irq``      met          +2 ps
                                                                                               (reduced)
3   input   ``i_rst_n``                        ``o_s_axis_tready``                met          +144 ps
4   input   ``u_input.x_r``                    ``u_input.ring_ok_r``              met          +206 ps
5   cache   ``u_port.look_strip_r``            ``u_ref_cache.tag_r``              +83 ps       met
6   filter  ``u_filter.u_wb_fifo.count_r``     ``u_warp.p2_sample_r``             met          +220 ps
                                                                                               (reduced)
=== ======= ================================== ================================== ============ ============

The line buffer and the DMA read side have no path in these reports. The 40
worst paths to macro pins are all in the warp, from +352 ps in the full build,
so every path into the 48 line RAM macros has more slack than that. The line
buffer registers the granted request before the RAM, the input stage takes
the video stream through a register slice, and a DMA read splitter steps to
its next burst one cycle after its grant (see the microarchitecture).

The list below gives, by the number of the path, the change that would add
slack to it.

1. The interface needs the reset to force every valid and ready output and
   ``o_irq`` low in the cycle it is sampled, so this feed-through stays. The
   reset reaches the output gates through a tree shared with other loads, and
   a separate copy of ``i_rst_n`` for the output gates would shorten it.
2. The same as path 1.
3. ``o_s_axis_tready`` is a flip-flop gated by the reset, ENABLE and the
   commit state, so the reset is its latest input. No change is needed now.
4. The accept enable of the input stage still fans out to more than 100
   loads. No change is needed now.
5. The lookup registers of a cache port drive more than 100 loads each. A
   second copy of ``look_strip_r`` would give room if the path grows.
6. The ready of the line buffer arbiter is combinational and reaches the
   warp's sample registers in the same cycle. No change is needed now.

5 Known Issues and Limits
=========================

* The paths of section 4.2 with under 100 ps of estimated slack (``i_rst_n``
  to ``o_m_axi_wvalid``, ``o_m_axi_rready``, ``o_irq`` and, in the reduced
  build, ``o_m_axis_tvalid`` and ``o_s_axis_tready``) are likely to fail
  after layout unless they are changed as listed.
* Hold is not checked by synthesis. The minimum delays are for layout.
* The block-sum arrays of the input stage are not in the netlist (section
  3.2), so the area grows when the estimators are added.
* Layout, equivalence and gate-level runs of the reduced netlist are
  described in ``doc/layout.rst``.
* The read of a one-read one-write macro at the address being written returns
  the old word in the model, which the wrappers rely on, but the macro's
  Liberty file does not state it.
