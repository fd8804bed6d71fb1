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
cannot be read, when a constraint line is not applied, or when the estimated
worst slack (section 4.1) is negative or is not taken at the clock of
3125 ps. The unbuffered slack is reported and not judged, because the
buffers that its high-fanout nets need are added in layout.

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
before placement, where its tree is built. The interface requires
``o_s_axis_tready`` and every valid output to be low in the cycle in which
the reset is sampled low, and an APB access phase in that cycle to end with
``o_apb_pslverr`` high and ``o_apb_prdata`` zero. The reset therefore also
has paths straight to those output ports, which fall under the 20%
feed-through budget. The AXI4 ready outputs and ``o_irq`` come from
flip-flops and have no such path.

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
``fakeregfile_64x64`` or ``fakeregfile_32x46``, which have a read and a write
port, with the write mask tied high and both port clocks on ``i_clk``. The
platform's ``fakeregfile_128x64`` is not used. Its M4 supply wires end
0.024 um from its M4 pins, where those of ``fakeregfile_64x64`` and
``fakeregfile_32x46`` end 0.072 um from theirs, and the router could not
clear the spacing faults at those pins.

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
in the full build, counted in the netlist of ``make synth``. The coarse
estimator's row store of 512 entries of 8 bits holds 4,096 bits and is built
from flip-flops.

================================================== ==================== =======
Instance                                           Macro                Macros
================================================== ==================== =======
``u_linebuf.u_ram``                                fakeram7_256x256     48
``u_cache.g_ref[*].u_ref_cache.g_bank[*].u_bank``  fakeram7_256x256     16
``u_coarse.u_load.u_band.u_ram``                   fakeregfile_64x64    64
``u_coarse.u_load.u_cur.u_ram``                    fakeregfile_64x64    64
``u_composer.u_band.g_bank[*].u_ram``              fakeregfile_64x64    64
``u_input.u_dec.u_acc_ram``                        fakeregfile_32x46    32
``u_input.u_bsum.u_out.u_ram``                     fakeregfile_32x46    32
``u_input.u_bsum.u_acc_ram``                       fakeregfile_32x46    16
``u_input.u_dec.u_data_fifo.u_ram``                fakeregfile_64x64    4
``u_writeout.u_data_fifo.u_ram``                   fakeregfile_32x46    6
``u_field_writer.u_data_fifo.u_ram``               fakeregfile_32x46    6
``u_warp.u_current``                               fakeregfile_32x46    6
``u_warp.g_window[*].u_even``                      fakeregfile_32x46    28
``u_warp.g_window[*].u_odd``                       fakeregfile_32x46    28
``u_spatial.u_store.g_lane[*].u_ram``              fakeregfile_64x64    64
================================================== ==================== =======

The reference cache has eight banks of 512 words (two in each of four
references), and the warp has four windows of one even and one odd array
each. The spatial filter's line store has four lanes of 1,024 words of
64 bits, one lane for each stored line, and each lane is 16 register files
deep. In the reduced build the line buffer is six ``fakeram7_256x256``
macros, each lane of the spatial filter's store is two ``fakeregfile_64x64``
macros, and the two decimator arrays fall under 4,096 bits and stay as
flip-flops. The reduced build has 128 macros.

4 Results
=========

4.1 Figures
-----------

Two slack figures are given. The estimated slack includes the buffers, clock
tree and port buffers that layout will add. The unbuffered slack is a timing
of the netlist as written, with an ideal clock and wires estimated from
fan-out, so a net that drives many loads has no buffer tree and is sized for
one load. Hold is not timed at this step. The table below gives the figures
of the full build of this RTL, read from ``timing_summary.txt`` of ``make
synth``. The same target gave +7 ps in its estimate and +46.2 ps unbuffered
on the RTL of release 1.1, and +43.0 ps and +87.6 ps on this RTL before the
reset was gated into the APB outputs. The layout
and the equivalence check take the reduced netlist of ``make equiv``
(``doc/layout.rst``), which keeps the units and has no summary of this kind.
The flat reduced build of an earlier RTL is given after the full build's
paths.

================================== ==================
Figure                             ``make synth``
================================== ==================
Cells                              939,568
Flip-flops                         199,948
Macros                             478
Total area                         384,193 um2
Macro area                         248,436 um2
Flip-flop area                     58,308 um2
Other logic area                   77,448 um2
Estimated worst slack              +8 ps
Unbuffered worst slack             +146.0 ps
Unbuffered total negative slack    0 ps
Unbuffered failing endpoints       0
Unbuffered failures at macro pins  0
Threads                            3
Wall time                          183 s
================================== ==================

The estimate names the reset's path to ``o_apb_pslverr`` as its latest
(+8.4 ps), followed by the reset's paths to ``o_m_axis_tvalid`` (+13.7 ps),
``o_s_axis_tready`` (+21.5 ps) and ``o_apb_prdata[3]`` (+42.9 ps). Among
paths between registers the estimate names the composer refinement's SAD
array input (``u_composer.u_refine.p2_fy_r`` to ``u_sad_array.pair_s1_r``,
+107.2 ps) as the latest, followed by the fine search's candidate offset
(``u_fine.u_load.search_r`` to ``u_fine.u_search.cand_ox_r``, +112.0 ps).
The worst unbuffered path runs from ``i_m_axi_rvalid`` to the read pool's
allow flag (``u_dma.u_rd.u_pool.allow_r[0]``, +146.0 ps) and crosses nets
of 262, 45 and 30 loads. The unbuffered reports list only failing paths and
the worst one, so the reset's paths to the APB outputs are known to have at
least +146.0 ps unbuffered, and no closer figure is reported. The worst
unbuffered path into the spatial filter ends at the write data of its line
store (``u_emitter.user_r`` to the macros' ``wdata_in``, +329.8 ps),
because each data bit of the store's write word drives the same pin of 64
register files and is left unbuffered.

The table below gives the flat reduced build of the coarse prediction and
compounding RTL before the sequencer's and the median unit's timing paths
were restructured, read from ``timing_summary.txt`` of ``make
synth-reduced``. Its four failing endpoints are the sequencer path that the
restructure removed. On the RTL of release 1.0 the same target gave an estimated
worst slack of +62 ps and an unbuffered worst slack of +139.8 ps.

================================== ========================
Figure                             ``make synth-reduced``
================================== ========================
Cells                              912,544
Flip-flops                         199,035
Macros                             128
Total area                         206,577 um2
Macro area                         73,978 um2
Flip-flop area                     58,042 um2
Other logic area                   74,557 um2
Estimated worst slack              +3 ps
Unbuffered worst slack             -325.8 ps
Unbuffered total negative slack    -1,149.3 ps
Unbuffered failing endpoints       4
Unbuffered failures at macro pins  0
Threads                            3
Wall time                          739 s
================================== ========================

The four failing endpoints are in the sequencer, from ``frame_count_r`` to
``list_len_r``. The estimate names the reset's path to ``o_m_axi_wvalid`` as
its latest. The netlist of ``make equiv``, which keeps the units and is the
one laid out, is described with its layout in ``doc/layout.rst`` sections 1
and 2.

Synthesis writes the same netlist for the same RTL at any thread count. Two
runs of the RTL of release 1.0, one of them by ``make synth``, wrote
identical netlists. The swings between runs (section 5) come from small
changes elsewhere in the design, which move the nets left without a buffer
tree.

The table below gives the worst paths of the spatial filter in its first
runs, with the change that removed each. The first row was measured by
``make synth`` on the integrated RTL. The other rows come from the script of
``make synth`` with ``vtnr_spatial`` as its top, in which every input of the
unit has the port budget of section 2.1. That budget is pessimistic for the
context table, which comes from the sequencer's flip-flops.

==================================== ===================================== ========= ========== ======================================
Start point                          End point                             Loads     Worst      Removed by
==================================== ===================================== ========= ========== ======================================
``i_m_axis_tready``                  line store macros' ``raddr_in``       231, 225, -1771.0 ps store read address registered
                                     (384 pins)                            64
``u_spatial.u_window.window_out_r``  ``u_spatial.u_shape.s1_dirsum_r``     80, 50,   -356.4 ps  horizontal clamp decoded into one-hot
                                                                           32, 31               selects a stage early
``i_ctx_table``                      ``u_spatial.u_shape.s9_blend_prod_r`` 7, 13, 12 -262.8 ps  each context setting copied a stage
                                                                                                ahead of its multiply
==================================== ===================================== ========= ========== ======================================

The store's read address was formed from the step of the output pipeline,
which the output port's TREADY controls, so the ready input reached the
address pins of every register file through two nets of over 200 loads. The
address is now registered, and only the read enable follows the step. The
horizontal edge repeat selected every column of the 5 by 5 window from the
clamp code of the pixel, whose decode drove nets of up to 80 loads before the
direction sums. The selects are now decoded into one-hot flip-flops a stage
earlier. The strength and gain were read from the context table through the
pixel's context select in the same cycle as their multiply. Each is now
copied a stage ahead.

The table below gives the paths of less than 150 ps of slack, and the slower
high-fanout paths of the same units, that the runs leading to release 1.0
showed,
with the change that removed each. The figures were read from the script of
``make synth`` with reports of every path up to 400 ps of slack added. The
refinement's row is a figure of the estimate, the others are unbuffered.

================================= ================================= ======== ========= ================================
Start point                       End point                         Loads    Worst     Removed by
================================= ================================= ======== ========= ================================
``u_dma.u_rd.take_r[1]``          ``u_dma.u_rd.u_pool.shared_r[5]`` 39 to 42 +43.8 ps  each grant bit formed from the
                                                                    (5 nets)           requests below it
``u_composer.u_band.fill_beat_r`` band macros' ``waddr_in``         35, 32   +89.7 ps  bank writes registered once more
``i_m_axi_rvalid``                ``u_dma.u_rd.err_info_r``         242, 219 +232.0 ps read word taken on every beat
``u_composer.u_refine.slot_r``    ``u_composer.u_refine.p1_rows_r`` 100, 319 +6.5 ps   slot settings copied while idle
================================= ================================= ======== ========= ================================

The arbiter of each DMA engine formed its grants as a chain, in which each
grant waited for the one before it. Those nets also select the granted
split's address, so the grant to the pool crossed five nets of about 40 loads
in turn. Each grant bit is now formed from the requests below it. The field
band wrote its second bank at the column less one, so one address bit passed
two nets of over 30 macro pins. Its writes now go through a register stage,
and a row is marked done from that stage, so that a query never sees a row
before its last entries are written. The DMA read engine loaded its read word
under the ID match of the beat, which shared a net of 242 loads with the
error report. The word is now taken on every read beat, because each
requester reads it only under its own valid. The composer refinement read the
predictors, range and block size of its slot through the loader's slot select,
whose flip-flop drives over 400 loads. It now copies them while idle and
reads the copies.

The table below gives the worst unbuffered path of each unit that failed in
the runs of ``make synth`` leading to release 1.0, with the change that
removed it.

================================ ================================== ========= ========== =========================================
Start point                      End point                          Endpoints Worst      Removed by
================================ ================================== ========= ========== =========================================
``u_input.y_r``                  ``u_input.dec_addr_r``             7         -211.0 ps  next decimated address formed a line ahead
``u_input.u_dec.s4_column_r[3]`` ``u_data_fifo.ram_count_r[6]``     1         -34.1 ps   lane selects decoded a stage early, enables
                                                                                           copied per lane
``u_dma.u_rd.take_r[4]``         ``g_track[4].u_track`` write       333       -246.6 ps  tracker written from a register
``u_dma.u_rd.take_r[5]``         ``u_dma.u_rd.u_pool.shared_r``     3         -182.1 ps  pool moves precomputed, allow registered
``u_dma.u_wr.g_split[1]``        ``u_dma.u_wr.g_split[1]``          5         -219.1 ps  write split steps a cycle after its grant
``.u_split.busy_r``              ``.u_split.addr_r[34:30]``
================================ ================================== ========= ========== =========================================

The outstanding-read and outstanding-write pools form every count, shared
count and allow flag that the next grant can lead to from their registers, so
the grant only selects among them, and the allow flags that mask the
arbiters' requests come from flip-flops. The write engine now steps a split to
its next burst one cycle after the grant, as the read engine does, which takes
the split's address adder off the arbiter's path. The write path did not fail
in the runs before the pool change although its logic was the same, so the
unbuffered results of one run do not bound those of another.

5 Known Issues and Limits
=========================

* The unbuffered results differ between runs of slightly different RTL, as
  section 4.1 shows, so a single run does not bound the worst path of the
  next RTL. The six full runs before release 1.0 gave +161.2 ps, -180.6 ps
  (read pool), -34.1 ps (decimator FIFO count), -142.4 ps (read pool),
  +71.1 ps (field band) and +177.4 ps, each failure on high-fanout nets that
  the estimate buffers. The full runs of the integrated RTL before this one
  gave -1771.0 ps (spatial filter store address), +11.0 ps (coarse cost
  surface), +46.2 ps (release 1.1), -387.3 ps (sequencer) and +87.6 ps.
* The worst unbuffered path of this RTL crosses nets of 262, 45 and 30
  loads from ``i_m_axi_rvalid`` to the read pool's allow flag (+146.0 ps).
* The reset reaches the valid outputs, ``o_s_axis_tready``,
  ``o_apb_pslverr`` and ``o_apb_prdata`` through output gates, as the
  specification requires their reset values in the cycle in which the reset
  is sampled. The estimate names the path from ``i_rst_n`` to
  ``o_apb_pslverr`` as its latest (+8.4 ps). After the port buffer it passes
  four inverters of the reset tree, the last of 81 loads, and the gate that
  forms PSLVERR. Its path to ``o_m_axis_tvalid`` (+13.7 ps) shares three
  of them, then a fourth of 111 loads and a gate of the spatial filter's
  output select. Layout meets these paths, which are its worst setup
  paths at both corners (``doc/layout.rst`` section 2.3).
* Hold is not checked by synthesis. The minimum delays are for layout.
* Layout, equivalence and gate-level runs of the reduced netlist are
  described in ``doc/layout.rst``.
* The read of a one-read one-write macro at the address being written returns
  the old word in the model, which the wrappers rely on, but the macro's
  Liberty file does not state it.
