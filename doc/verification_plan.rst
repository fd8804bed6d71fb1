==========================
Verification Plan
==========================

1 Approach
==========

The block is checked against one transaction-level reference model, a
SystemVerilog class in ``dv/model``, written from the specification
(``doc/interface.rst``) without reference to the RTL. Where the model and the
design disagree, the specification decides which one is changed. The model
maps the accepted input beats, the register writes and the memory's error
ranges to output frames, stored history, decimated copies, field entries,
STATUS events and statistics, bit for bit.

Independent checks of the model itself run in ``make test-model``. A NumPy
script (``dv/scripts/make_phantoms.py``) writes speckle phantoms into
``dv/tests/cases``, and ``dv/scripts/check_model.py`` recomputes the model's
results on them with NumPy and SciPy: the median with ``numpy.median``, the
warp with ``scipy.ndimage.map_coordinates`` at order 1, and the decimation,
repair, blend and motion search directly. The spatial filter is recomputed
from its formulas with NumPy, with floor divisions, on the speckle phantom
with motion and on step-edge and thin-line phantoms.

The hardest units also have testbenches of their own, each with its own
reference written from the unit contracts in ``doc/microarchitecture.rst``.
Every test is self-checking, runs on a fixed seed and ends with one line
``TEST PASSED`` or ``TEST FAILED``. Tests are listed in ``dv/tests/*.list``
and run by ``make test``, which closes with a line ``N passed, N failed``.

A test that fails on the present design stays in its list and is named in
``dv/tests/known_issues.txt``, one line each, with the key of the ``RESULT``
line it fails on and the reason. The top-level testbench counts a missed
target (a ``RESULT`` line that says ``FAIL``) apart from every other error,
and a run that reaches its end closes with ``TEST FAILED <errors> errors,
<missed> missed targets``. The runner excuses the failure of a listed test
only when all of the following hold:

* the run ended on that closing line, with no simulator error before it, so
  a hang, a stop at the error limit, an assertion, a time-out or a crash is
  never excused,
* the ``RESULT`` line of the named key says ``FAIL`` and no other ``RESULT``
  line does,
* every error counted is a missed target, one for each failed ``RESULT``
  line.

Any other failure of a listed test fails the run as for any test. A listed
test that passes is reported so that its line can be removed, and a line of
the file that cannot be read or names a test in no list fails the run.
``make coverage`` judges the listed tests by the same rule.

``dv/tests/planted.lst`` holds deliberate test errors. Each line repeats a
listed test with a testbench plusarg that plants an error, and ``make test``
fails unless that run fails, reaches its closing line and is refused.
``top_motion_accuracy_b8_planted`` changes the expected value of the first
pixel of frame 1 (``+plant_mismatch=1``) in the configuration of
``top_motion_accuracy_b8``, so one output mismatch stands beside the accuracy
figure that the entry names. The design is not changed.

2 Testbenches
=============

The table below lists the testbenches.

=============== ==================== ==========================================================
Testbench       Files                Scope
=============== ==================== ==========================================================
Top level       ``dv/tb``            The block at its ports, the reference model, the DRAM model
Sequencer       ``dv/unit/seq``      Slots, holds, history, flush, commit check, scheduler
DMA             ``dv/unit/dma``      Requesters against the DRAM model
Tile cache      ``dv/unit/cache``    Windows, misses, commit waits, poison
Median          ``dv/unit/median``   Insert stages against a sort
Coarse          ``dv/unit/coarse``   Decimated search, current ring, band, failures, rate
Fine            ``dv/unit/fine``     Fine search, DEV, window failure rule, cycles per block
Composer        ``dv/unit/composer`` Predictors, field band, refinement, failures, rate
DRAM model      ``dv/unit/dma``      Self-check of the memory model
Model scenarios ``dv/model``         Hand-worked outcomes of the model
Model coarse    ``dv/model``         Hand-worked coarse predictions and penalty scaling
Model accuracy  ``dv/model``         Motion accuracy of the specified search on textures and on
                                     the accuracy phantoms, over PENALTY
Spatial filter  ``dv/unit/spatial``  Filter against the model, pass-through, frame boundaries, resets
=============== ==================== ==========================================================

The top-level testbench is class based: an APB4 driver, a stream source with
random TVALID gaps and every malformed shape, a stream sink with random
TREADY and a stability check, a monitor that passes every accepted beat and
register write to the model, a scoreboard, a performance monitor, and a cycle
watchdog. The DRAM model (``dv/common/vtnr_axi_mem.sv``) has a set read
latency, random ready on AR, AW and W, random gaps on R and B, reordering and
interleaving across IDs, error injection by address range and protocol
checks of its own. ``dv/tb/README.rst`` lists every top-level test.

The spatial filter testbench drives ``vtnr_spatial`` through its ports with a
context table. Each frame's settings are drawn by a constrained class with
the extremes weighted (STRENGTH 0 and 256, THRESHOLD 0 and 65535, GAIN 0 and
255, widths of 64 and of the build's maximum), and its content is a level
with noise, a step edge at one of four angles, one-pixel lines at 0, 45, 90
and 135 degrees, a ramp, random extremes or one value everywhere. The
expected pixels come from the model's ``spatial_pixel`` function. A context
entry not held by a frame is filled with random settings. The source inserts
random TVALID gaps, and the sink is ready on 70% of cycles with holds of one
to three lines. The monitor checks every output pixel with TUSER and TLAST,
the AXI4-Stream stability rule, ``o_px_sent``, ``o_frame_sent`` and its
context, TVALID and TREADY low while reset is sampled, an output that holds
between clock edges while an enabled frame is in the unit, and, for a
disabled frame, TVALID, TREADY and the payload equal to those at the input in
the same cycle. A frame whose ENABLE or WIDTH differs must not enter before
the earlier frame's last pixel is sent, and a cycle watchdog ends a run in
which no pixel moves for 40,000 cycles, not counting the cycles in which the
testbench itself holds the output or idles the input. The tests run in a
build of at most 512 x 512 pixels, and ``spatial_full`` runs the full-size
build.

Every testbench stops a run at 1,000 errors with ``TEST FAILED`` and the
count, so that a fault that keeps data moving still ends in a verdict. The
coarse and composer testbenches end a run in which no descriptor leaves the
unit for 200,000 cycles while the sink is ready. The top-level testbench fails
an APB access that gets no PREADY within 1,000 cycles and ends a run in which
no port moves for 1,000,000 cycles.

3 Simulators and Start States
=============================

Every list runs in two-state simulation with every variable of the design
started from random values. The four-state list (``dv/tests/four_state.lst``)
runs a subset of the top-level tests in the four-state simulator from unknown
values and from a random start state, in ``make test``. Assertions are on in
every run.

4 Features and Tests
====================

The table below maps each feature of the specification to the tests that
check it.

============================================= =============================================
Feature                                       Tests
============================================= =============================================
Registers, W1S, W1C, PSLVERR, strobes         ``top_registers``, ``top_irq``
Commit check and refusal                      ``top_commit_overlap``, ``seq_commit``,
                                              ``seq_commit_cycle``
Enable, start in mid-frame                    ``top_enable_midframe``,
                                              ``top_malformed_mid_start``, ``seq_enable``
Reset, first-cycle access                     ``top_reset_midtraffic_s40`` and ``s41``,
                                              ``top_sof_first_cycle``,
                                              ``top_apb_first_cycle``, ``seq_reset_*``
APB transfer that meets a reset               ``top_apb_reset_phases``,
                                              ``fs_apb_reset_phases``
Malformed frames                              ``top_malformed_*``
Sizes off the block grid, odd 8x8 block count ``top_odd_sizes``, ``top_width_8mod16``
Thin frames at the width and height limit     ``top_thin_wide``, ``top_thin_tall``
History, references, flush causes             ``top_size_change``, ``top_flush``,
                                              ``seq_flush``, ``seq_history``
Slot holds and commit counters                ``top_slow_write``, ``seq_slow_ack``,
                                              ``seq_slot_ref``, ``seq_read_hold``
Scene cut                                     ``seq_scene_cut``, ``top_scene_cut``
Read errors                                   ``top_read_error_*``, ``dma_partial_err_s7``,
                                              ``top_motion_read_error_*``,
                                              ``cache_errors_*``, ``seq_read_err``,
                                              ``coarse_read_errors_s10``,
                                              ``composer_field_err``, ``fine_poison``
Read error charged after its context ends     ``dma_late_error``, ``seq_read_err_late``,
                                              ``top_read_error_late_s75`` and ``s76``
Write data ahead of its address               ``dma_clean_wmode*``, ``dma_wmode*``,
                                              ``top_wmode0_s71`` to ``top_wmode3_s74``
In-flight limit, TUSER in mid-frame           ``input_inflight_b16``, ``input_inflight_b8``,
                                              ``input_enable_early_tuser_*``,
                                              ``input_tuser_in_tail_*``
Write errors                                  ``top_write_error_*``, ``seq_write_err``
Backpressure without loss                     ``top_sink_hold``, ``top_stall70``,
                                              ``top_aw_hold``, ``top_w_hold``
All candidates equal                          ``top_equal_candidates``
Median and blend                              ``median_*``, every top-level test
Motion search to a quarter pixel              ``top_motion_accuracy_b16``, ``_b8``,
                                              ``_zoom_b16``, ``_zoom_b8``, ``_fine_b16``,
                                              ``model_accuracy``, ``model_phantoms``,
                                              ``fine_shift``
Coarse search, penalty, current ring          ``coarse_*``
Coarse prediction from the row above, its     ``model_predict`` (hand-worked rows),
edge rules and lost neighbours, penalty       ``make test-model`` (every phantom of
scaling, 8 x 4 support at 8x8                 ``dv/tests/cases``, with read errors),
                                              every top-level test with motion
Sub-sample offset, clamped fine-search        ``coarse_surface_*`` (constructed cost
centre and its window post                    surfaces), ``coarse_random_*``,
                                              ``top_motion_edge_s95``, ``_s96``
Fine search rounds, ties, clamp, DEV          ``fine_*``
Composition, field band, refinement           ``composer_*``
Vectors off every border, partial blocks      ``top_motion_borders``
Every search range from 4 to 16               ``top_motion_range``, ``top_motion_edge_s95``,
                                              ``_s96`` (motion at the edge of the range)
Tile-cache conflicts between blocks           ``top_tput_opposite_*``, ``top_tput_rotation_*``
Tile cache posts, handles, releases, reuse    ``cache_*`` (own model, DRAM stand-in with
                                              latency, stalls and errors)
Stale tiles after history depth changes       ``top_history_drop``, ``cache_reuse_*``
Read error under several DRAM timings         ``top_read_error_timing_b8``
Flush and size change, write channel held     ``top_flush_size_aw_hold``
Write error with motion, composition by       ``top_write_error_motion``
frame distance
Lost v1 and its substitute                    ``composer_lost_*``, ``composer_field_row``,
                                              ``model_scenarios``
Random register sets over the whole range     ``top_random_s11`` to ``s16``,
                                              ``seq_random_s31`` to ``s36``
Register sets changed between frames with     ``config_random_*``,
motion, refused commits, FLUSH and ENABLE     ``top_motion_random_*``
Error ranges, channel holds, resets in        ``fault_random_*``
traffic, STATUS and error records under
traffic
Spatial filter output, bit for bit            ``spatial_random_*``, ``spatial_thin16``,
                                              ``spatial_equal``, ``model_scenarios``
Spatial filter settings per frame, STRENGTH   ``spatial_random_*``, ``spatial_changes_s1``,
over 256 refused                              ``model_scenarios``
Thin lines at 16 bits, contrast past 17 bits  ``spatial_thin16``, ``make test-model``
ENABLE clear, pass-through in the same cycle   ``spatial_random_*``, ``spatial_changes_s1``
Equal frames back to back, no lost cycle      ``spatial_boundary_*``, ``spatial_full``
ENABLE or WIDTH change between frames         ``spatial_changes_s1``, ``spatial_gaps_s1``
Last two lines completed without input        ``spatial_gaps_s1``
Filter reset in mid-frame, in the completion  ``spatial_reset_s1``, ``s2``
and in pass-through, frame in the first cycle
Write data whole before its request           ``a_w_no_data_wait`` and the
                                              requesters' ``a_data_whole`` in every
                                              top-level test
Spatial filter registers, STRENGTH limit      ``top_registers``, ``trace_apb_strobes``,
                                              ``trace_commit_bounds``
Spatial filter on flat fields, step edges     ``top_sp_uniform``, ``top_sp_equal``,
and one-pixel lines at four angles            ``top_sp_edges_d8``, ``_d16``,
                                              ``top_sp_lines_d8``, ``_d16``
ENABLE and WIDTH changes at the filter        ``top_sp_changes``, ``config_random_sp_*``
Filter under back pressure and reset          ``top_sp_sink_hold``, ``top_sp_stall70``,
                                              ``top_sp_reset_*``, ``top_sp_*_first_cycle``
Filter with errors, cuts, flush, malformed    ``top_sp_read_error_*``,
frames and random sets                        ``top_sp_motion_read_error_b8``,
                                              ``top_sp_scene_cut``, ``top_sp_flush``,
                                              ``top_sp_malformed_*``, ``top_sp_random_*``,
                                              ``top_random_*``, ``fault_random_sp_s601``
In-flight limit at the output port            ``input_inflight_*``,
                                              ``top_tput_sp_limit_2048x128_b8``
============================================= =============================================

The coarse testbench builds its surface tests from a current frame of
constant level and a reference that adds a column term g(x) and a line term
h(y), so the plain SAD of a candidate is four times the sum of the two terms
over the support. The terms are chosen so that each designed block row or
column has one given neighbourhood around its winner: a tie at 0.5 or 1.5
(4n = den or 4n = 3 x den), a value just past either, a flat
neighbourhood, a winner above its outer neighbour by less than the penalty,
a winner at either edge of the coarse search, and an offset of 2 toward the
edge of a range that is not a multiple of four. Each test counts the cases
it reaches and fails when a case that its range and penalty allow is
missing.

``top_motion_edge_s95`` and ``_s96`` run every RANGE from 4 to 16 on a random
small register set, four frames each, with steps between 4 x RANGE - 6 and
4 x RANGE + 2 quarter pixels on one or both axes, so that coarse winners sit
at the edge of the coarse search and centres are clamped. The output,
vectors and statistics are compared with the model.

5 Targets
=========

The targets are measured as the specification's section 10 defines them.
The table below gives the test of ``make test`` that prints each figure on a
``RESULT`` line, and the limit that the test applies.

=================================== ===================================== ================
Target                              Tests                                 Limit
=================================== ===================================== ================
Throughput, whole-pixel motion      ``top_tput_512x512_b16``, ``_b8``,    1.25 cycles
                                    ``top_tput_2048x128_b16``, ``_b8``    per pixel
Line latency, every line            The same tests                        2 x B x W + 4096
Throughput with 70% video stalls    ``top_tput_stall_512x512_b16``        Reported
Worst-case read load                ``top_tput_worst_512x512_b8``         Reported
Cache conflicts                     ``top_tput_opposite_b16``, ``_b8``,   1.25 cycles
                                    ``top_tput_rotation_b16``, ``_b8``    per pixel
Motion accuracy                     ``top_motion_accuracy_b16``, ``_b8``, 95%
                                    ``top_motion_accuracy_zoom_b16``,
                                    ``_zoom_b8``, ``_fine_b16``
Speckle reduction, no motion        ``top_speckle_static``                1.6
Speckle reduction with motion       ``top_speckle_motion``                1.6
Throughput, filter on               ``top_tput_sp_512x512_b16``, ``_b8``, 1.25 cycles
                                    ``top_tput_sp_2048x128_b16``, ``_b8`` per pixel
Line latency, filter on             The same tests                        2 x B x W + 4096
Cache conflicts, filter on          ``top_tput_sp_opposite_b16``, ``_b8`` 1.25 cycles
                                    ``top_tput_sp_rotation_b16``, ``_b8`` per pixel
Limit hold cycles at full rate      Every judged ``top_tput_*`` test      0
Limit engaging after lost cycles    ``top_tput_sp_limit_2048x128_b8``     Above 0
4096x64 at 8x8, filter on           ``top_tput_sp_4096x64_b8``            Reported
Equal-width frame boundary          ``top_sp_boundary_b16``, ``_b8``      0 cycles
Further speckle reduction           ``top_sp_speckle``                    1.3
Edge width growth                   ``top_sp_edge``                       1 pixel
Filter boundary, equal frames       ``spatial_boundary_*``,               0 lost cycles
                                    ``spatial_full``
=================================== ===================================== ================

5.1 Throughput and latency
--------------------------

The throughput tests run frames back to back with a 200-cycle read latency
and AWREADY, WREADY and ARREADY each high on a random 70% of cycles, with the
source always valid and the sink always ready. The content is a smooth
texture with 30% multiplicative speckle, new in every frame, that moves by two
pixels on one axis and one on the other between frames, the direction turning
by a quarter turn each frame. RANGE is 16, PENALTY is its reset value of 8
and HISTORY is 5. Eight frames are run, the period is measured from the first
output pixel of each frame from frame 4 on to that of the next frame, and the
latency of every line of every frame is compared with the limit. Each test also reports the R
beats per cycle over the measured periods.

``top_tput_worst_512x512_b8`` replaces the texture with flat speckle that is
new in every frame, so the best vectors scatter over the whole range, at 8x8,
RANGE 16 and PENALTY 0. Its figures are reported and not judged. The two
cache-conflict patterns are judged like the other throughput tests, with six
frames each. In ``top_tput_opposite_*`` the left half of the frame moves by
(+1, +4) pixels per frame and the right half by (-1, -4), so the composed
vectors of neighbouring blocks in one block row differ by up to 32 lines. In
``top_tput_rotation_*`` the content turns about the frame centre by 0.01 rad
per frame, about 3.6 pixels at the corners.

The runs with the filter on (``top_tput_sp_*``) take the same frames, memory
timing and judgement, with ENABLE set and the other filter settings drawn.
The opposite and rotation runs with the filter on take eight frames, like
the whole-pixel runs. ``top_tput_sp_4096x64_b8`` is reported and not judged.
Every throughput test prints the cycles in which the input was refused with
the pixels accepted and not sent at the limit of the specification's
section 10, which must be zero in the judged runs. In
``top_tput_sp_limit_2048x128_b8`` ARREADY is held low for 12,000 cycles in
frame 5, so that the chain falls behind the input, and the count must be
above zero while every frame is still output and checked. The filter-off
figures come from the ``top_tput_*`` runs without ``_sp``.

5.2 Motion accuracy
-------------------

``top_motion_accuracy_b16`` and ``top_motion_accuracy_b8`` run 128x96 frames
of 8 bits at RANGE 16, HISTORY 5 and the reset PENALTY of 8. The content is a
sum of six plane waves of 0.03 to 0.12 cycles per pixel (the band of
``texture_subpixel.hex``), with directions spread over a half turn, computed
at the exact displaced position so that every shift is exact. The waves are
built from 24 fixed draws per block size, kept in ``vtnr_motion_scene``
(those of seed 71 at 16x16 and 72 at 8x8 in the two-state simulator), so
every simulator and the model testbench ``tb_model_phantoms`` build the same
frames. Drawn at run time, the waves would follow the simulator's own random
generator and differ between simulators. The ten shifts
between frames range from (0.25, -0.5) to (-15.5, 14.5) pixels and take every
quarter-pixel fraction and both signs on both axes. Vector index 0 of frame t
is read from its field entry in DRAM before the slot is reused, and is
compared with the true shift.

``top_motion_accuracy_zoom_b16`` and ``_zoom_b8`` run ``zoom_rotation.hex``,
ten 192x144 frames of 8 bits written by ``dv/scripts/make_phantoms.py``. Its
texture (six plane waves of 0.02 to 0.07 cycles per pixel, light noise)
turns by 0.01 rad and grows by 1% per frame about the frame centre and drifts
by (2.6, -1.8) pixels per frame, so the motion varies smoothly across the
frame, by up to 3.2 pixels per component between the blocks of one frame,
and every true vector is within 4.3 pixels per component. The true
vector of each block is taken at its centre and kept, in 1/64 pixel, in
``zoom_rotation_truth.txt`` from the same script. The field region is
compared with the model byte for byte, so the test measures the model
frame's vectors.

``top_motion_accuracy_fine_b16`` runs ``fine_texture.hex`` in the same way at
16x16, HISTORY 2 and every other field at its reset value. The texture is
still and has features of about two pixels: random nodes every two pixels,
expanded bilinearly, with fine noise added and a Gaussian smoothing of half
a pixel, all on a quarter-pixel grid. The three 128x96 frames of 8 bits
sample that grid at whole-frame offsets, so every shift is exact, and each
frame carries new noise of one level. The steps between frames are drawn
from -12 to 12 quarter pixels per axis. The file holds draw 2 of the fine
texture (steps (-8, 9) and (-3, -5)), and ``fine_texture_truth.txt`` gives
each block's true vector in the format of the zoom truth. Two frames of 35
counted blocks enter the figure.

A block is textured when its mean absolute deviation ``DEV / B^2`` is at
least ``8 x 2^(D-8)``, D being the depth in bits. A block is counted when it
is textured, lies whole inside the frame, and the block displaced by its true
vector, with the samples its interpolation reads, lies inside the frame. A
counted block is within a quarter pixel when valid flag 0 of its entry is set
and each component differs from the true vector by at most one quarter pixel.
The figure is the share of counted blocks within a quarter pixel. Textured
blocks whose true match reaches outside the frame are reported on a separate
line and not judged, because the clamped samples there do not hold the moved
content. Each of the four tests also runs a model of its own at PENALTY 0 on
the same frames and prints that figure on a ``RESULT`` line, reported only.

``make penalty-sweep`` measures the model alone at 8 bits for PENALTY 0 to 64
on both phantoms and the fine texture at both block sizes, and on the band and natural textures of
``model_accuracy`` (seed 1), first with the release 1.1 support of 4 x 4
decimated samples at 8x8 and then with the 8 x 4 support of the
specification. The 16x16 figures do not depend on the 8x8 support. The table
below gives the share of counted blocks within a quarter pixel, in percent,
with the 8 x 4 support.

======= ======= ======= ======= ======= ======= ======= ======= =======
PENALTY Test    Test    Zoom    Zoom    Band    Band    Natural Natural
        16x16   8x8     16x16   8x8     16x16   8x8     16x16   8x8
======= ======= ======= ======= ======= ======= ======= ======= =======
0       95.7    92.2    90.3    90.1    96.3    93.2    88.2    64.3
2       96.6    92.9    93.2    91.2    97.5    93.4    88.4    64.3
4       97.4    93.1    94.8    92.0    97.9    93.4    88.7    64.4
8       98.6    92.2    96.8    92.6    98.6    93.6    88.8    64.4
16      99.7    89.8    99.0    92.9    97.3    93.5    88.5    64.3
32      98.6    63.5    99.6    92.2    87.0    86.8    86.9    63.4
64      79.1    82.7    99.4    88.7    68.7    74.3    79.6    58.8
======= ======= ======= ======= ======= ======= ======= ======= =======

The table below gives the 8x8 figures of the same runs with the 4 x 4
support.

======= ======= ======= ======= =======
PENALTY Test    Zoom    Band    Natural
        8x8     8x8     8x8     8x8
======= ======= ======= ======= =======
0       89.1    81.0    90.2    63.1
2       90.2    83.0    91.3    63.2
4       91.1    85.0    91.8    63.6
8       91.7    87.8    92.3    63.6
16      91.0    91.4    92.2    63.4
32      79.3    91.9    84.9    62.3
64      70.2    91.5    76.6    54.0
======= ======= ======= ======= =======

The table below gives the model's figures on ``fine_texture.hex`` (draw 2)
from the same runs, with the 8 x 4 support. The model runs it at HISTORY 5,
which leaves vector index 0 unchanged.

======= ======= =======
PENALTY Fine    Fine
        16x16   8x8
======= ======= =======
0       65.7    85.5
2       68.6    88.8
4       75.7    90.3
8       90.0    91.5
16      92.9    91.2
32      98.6    70.9
64      98.6    89.4
======= ======= =======

``make fine-texture`` measures the model at PENALTY 8 on ten draws of the
fine texture, written into the build folder by ``make_phantoms.py
--fine-draws``. A miss is charged to the coarse search when the coarse
vector lies more than one decimated pixel from the true vector on either
axis. The table below gives the share within a quarter pixel, in percent.

==== ============== ======= ======= ==================
Draw Steps          16x16   8x8     Coarse misses,
                                    16x16 and 8x8
==== ============== ======= ======= ==================
0    (-11, -8),     94.3    97.6    4 of 4, 7 of 8
     (6, -3)
1    (12, 4),       97.1    98.8    2 of 2, 3 of 4
     (-4, -7)
2    (-8, 9),       90.0    91.5    7 of 7, 24 of 28
     (-3, -5)
3    (-9, 3),       98.6    100.0   0 of 1, 0 of 0
     (12, -5)
4    (-8, -1),      92.9    97.3    4 of 5, 8 of 9
     (7, 2)
5    (2, 1),        97.3    99.1    0 of 2, 3 of 3
     (0, 8)
6    (1, 6),        98.6    99.1    1 of 1, 3 of 3
     (11, -4)
7    (8, -8),       71.4    80.0    20 of 20, 65 of 66
     (8, -7)
8    (-4, 9),       95.7    98.2    3 of 3, 6 of 6
     (-2, -3)
9    (-9, 10),      82.9    94.8    11 of 12, 17 of 17
     (7, 9)
All                 91.9    95.7    52 of 57,
                                    136 of 144
==== ============== ======= ======= ==================

Five of the ten draws miss 95% at 16x16 (71.4% to 94.3%), and 52 of the 57
misses at 16x16 have a coarse vector more than one decimated pixel from the
truth. The 4 x 4 averaging of the decimated frame removes most of a
two-pixel texture, so the coarse search of the specification's section 8.2
often settles in a wrong basin and the fine search, at plus or minus 2
pixels about it, cannot reach the true vector. A larger PENALTY pulls the
coarse vector towards its prediction, which helps here only because these
steps stay within 3 pixels, and it costs the test phantom at 8x8 and, at 64,
at 16x16.

No PENALTY gives 95% at 8x8 on both phantoms with either support. The reset
value of 8 (``PENALTY_RESET``) keeps the 8 x 4 support and gives the best
lower of the two 8x8 figures (92.2% and 92.6%) among the values that keep
16x16 at 97.1% or more on the test phantom. Both 8x8 figures miss the 95%
target (section 7).

The textures of ``model_accuracy`` are reported and not judged. A new
texture every third frame, shifts drawn up to the search range and, for the
natural texture, a 1/f spectrum down to 1/64 cycles per pixel probe the
limits of the search rather than the requirement's textured content, so the
natural texture stays far below 95% at any PENALTY.

5.3 Speckle reduction
---------------------

``top_speckle_static`` and ``top_speckle_motion`` read the phantoms
``speckle_static.hex`` and ``speckle_motion.hex`` of ``dv/tests/cases`` and
run them at HISTORY 5 and WEIGHT 256, at 16x16 and then at 8x8 blocks. For
the frames that have four references, the standard deviation of each uniform
region of the phantom (background, bright disc, dark box) is averaged over
the frames, for the input and for the output. In the moving phantom the
regions move one pixel right per frame and one pixel down every second
frame, and the regions are taken at their position in each frame. The
smallest ratio of the three regions is the figure.

5.4 Spatial filter
------------------

The filter's figures are measured twice, at the ports by the top-level tests
and on the reference model by ``make test-model``, each time against the
model's frame before the filter. The specification gives no settings for
them, so this plan judges them at STRENGTH 256 with THRESHOLD 32 at 8 bits
(scaled by 2^(D-8) at a depth of D bits) and GAIN 64 in the model check, and
GAIN 255 at the ports. The reset values (THRESHOLD 32, GAIN 64) are the model
check's settings at 8 bits.

``top_sp_boundary_b16`` and ``_b8`` measure the cost of a frame boundary
between frames of equal width and ENABLE. Six 256x96 frames run twice from
reset with fixed memory timing, the source always valid and the sink always
ready, first with the filter off and then on. The figure is the largest
difference in the cycle at which an input line is taken, plus the spread of
the delay from output line y + 2 without the filter to output line y with
it, over every line but the last two of each frame.

``top_sp_speckle`` runs ``speckle_motion.hex`` at both block sizes, HISTORY 5
and WEIGHT 256, at STRENGTH 256 with the reset settings and with THRESHOLD
128 (32 at 8 bits, for the phantom's 10 bits) and GAIN 255. In each region
the standard deviation is taken over the pixels whose 5x5 window lies inside
the region, averaged over the six frames, and the figure is the smallest
ratio of input to output of the three regions.

``top_sp_edge`` runs ``edge_speckle8.hex``, a vertical step between two
levels of the speckle phantom with speckle new in every frame, at STRENGTH
256 with THRESHOLD 32 and GAIN 255, THRESHOLD 32 and GAIN 0, the reset
settings, and THRESHOLD 64 and GAIN 255. The column profile is averaged over
every line but two at each border and over the frames, the two levels are
the means of the columns more than six pixels from the step, and the 10% and
90% crossings nearest to the 50% crossing are interpolated linearly. The
figure is the width after the filter less the width before it. The first
setting is judged against one pixel, GAIN 0 must exceed it, and the other two
are reported.

In ``make test-model`` the speckle figure runs ``speckle_motion.hex`` with
the estimators at HISTORY 5 and WEIGHT 256, at 16x16 and at 8x8 blocks. In
the frames with four references, the standard deviation of each uniform
region (eroded by three pixels and holding at least 64 pixels) at the
filter's input is divided by that at its output, and the smallest ratio is
the figure. The edge figure runs ``edge_speckle8.hex`` and
``edge_speckle16.hex`` (72x66, a vertical step between the echo levels 0.08
and 0.6, new speckle in every frame) at 16x16 blocks, HISTORY 5 and WEIGHT
256. The profile across the columns is averaged over lines 4 to 61, the low
and high levels are the means of the columns 4 to 27 and 44 to 67, and the
10% to 90% width is taken between the interpolated crossings. The widening is
the output's width less the input's, averaged over the frames with four
references. It must be at most one pixel, and with GAIN 0 more than one
pixel. The same frames are also run at the reset values, and that widening is
reported.

The table below gives the figures of the last runs.

================================ ==================== ============= ==========
Figure                           Measured by          Result        Limit
================================ ==================== ============= ==========
Deviation ratio, 16x16 blocks    ``top_sp_speckle``   1.835         1.3
Deviation ratio, 8x8 blocks      ``top_sp_speckle``   1.867         1.3
Edge widening, GAIN 255          ``top_sp_edge``      0.67 pixel    1 pixel
Edge widening, GAIN 0            ``top_sp_edge``      1.89 pixels   over 1
Edge widening, reset values      ``top_sp_edge``      0.97 pixel    reported
Deviation ratio, 16x16 blocks    ``make test-model``  2.15          1.3
Deviation ratio, 8x8 blocks      ``make test-model``  1.72          1.3
Edge widening, 8 bits            ``make test-model``  0.10 pixel    1 pixel
Edge widening, 8 bits, GAIN 0    ``make test-model``  1.92 pixels   over 1
Edge widening, 16 bits           ``make test-model``  0.04 pixel    1 pixel
Edge widening, 16 bits, GAIN 0   ``make test-model``  1.87 pixels   over 1
================================ ==================== ============= ==========

The boundary tests of the filter testbench run four to eight frames of one
width with the filter on, the source always valid and the sink always ready.
The width is random in ``spatial_boundary_s1`` to ``s3``, and 64 and 512 in
``spatial_boundary_w64`` and ``_w512``. ``spatial_full`` measures three
frames of 4,096 pixels a line that follow a change of width. The input must
take a pixel on every cycle from the first pixel to the last, and the output
must send one on every cycle from its first pixel to its last. Each test
prints both counts on a ``RESULT`` line.

6 Cover Points
==============

Cover points are measured by bins or by goals. A bin belongs to a covergroup of the
top-level testbench (``dv/tb/vtnr_coverage.svh``, sampled by
``dv/tb/tb_coverage.svh``) or of the tile cache testbench, and
``doc/coverage.rst`` gives these covergroups. A goal is a count that the
sequencer testbench requires before it passes a test, and a test that misses
its goal fails. The spatial filter testbench holds the covergroups
``cg_spatial_pixel`` and ``cg_spatial_frame`` of
``dv/unit/spatial/tb_spatial.sv``, and the other testbenches hold none.

The table below lists the scenario cover points with the tests meant to reach
them and what measures each. Bins named without their covergroup are in
``cg_config``.

====================================== ==================================== ================================================
Cover point                            Reached by                           Measured by
====================================== ==================================== ================================================
Both block sizes                       ``top_random_*``                     Bins ``block8``, ``block16``
Depths 8, 10, 12 and 16                ``top_random_*``                     Bins ``depth8`` to ``depth16``
History depths 1 to 5                  ``top_random_*``, ``seq_history``    Bins ``history1`` to ``history5``, and a goal
                                                                            of a frame with each reference count 0 to 4
Every malformed shape                  ``top_malformed_*``                  The seven bins of ``cg_shape``
Extra lines after a frame              ``top_malformed_extra_lines``        Bin ``extra_lines`` of ``cg_shape``
Odd block count at 8x8                 ``top_width_8mod16``                 Bin of ``cp_size_8mod16_b8``
Read error on a reference in mid-frame ``top_read_error_*``                 Bins of ``cg_read_error``, each read source
                                                                            crossed with SLVERR and DECERR
Write error on a history slot          ``top_write_error_*``                Bins of ``cg_write_error``, each region and
                                                                            each response
Size change with reads in flight       ``top_size_change``                  Bin ``size`` of ``cg_flush``
Flush command with reads in flight     ``top_flush``                        Bin ``command`` of ``cg_flush``
Slot base change and its drain         ``seq_flush``                        Goals of a flush on a base change and of a
                                                                            start of frame held for the drain
Start of frame waiting for a free slot ``top_slow_write``, ``seq_slow_ack`` Bin ``slot_not_free`` of ``cg_hold``
All four contexts in use               ``seq_ctx_busy``                     Goal of four starts of frame held on a busy
                                                                            context
Output held low for longer than a line ``top_sink_hold``,                   Bins ``filter_off`` and ``filter_on`` of
                                       ``top_sp_sink_hold``                 ``cg_output_hold``
Spatial settings at their extremes     ``top_sp_*``, ``top_random_*``       Bins of ``cg_spatial``: ENABLE, STRENGTH 0
                                                                            and 256, THRESHOLD 0 and 65535, GAIN 0 and
                                                                            255, each depth with the filter on
ENABLE and WIDTH changes at a frame    ``top_sp_changes``,                  Bins of ``cg_spatial_change``
boundary                               ``config_random_*``
Write channel held low for a block row ``top_aw_hold``, ``top_w_hold``      Not measured
32 reads and 16 writes outstanding     ``dma_random_*``                     Not measured
Refill waiting for an uncommitted row  ``cache_random_*``                   Bin ``waited`` of ``cg_refill``
Filter direction with edge weight 0,   ``spatial_random_*``,                Cross ``x_direction_weight`` of ``cg_spatial_pixel``
between and 256                        ``spatial_thin16``
Every frame edge and corner            ``spatial_*``                        Cross ``x_column_line`` of ``cg_spatial_pixel``
STRENGTH, THRESHOLD and GAIN at both   ``spatial_random_*``                 Bins of ``cg_spatial_frame``
ends
Frame entering over the earlier        ``spatial_boundary_*``,              Bin ``overlap`` of ``cg_spatial_frame``
frame's last lines, and after a change ``spatial_changes_s1``               and ``after_change``
====================================== ==================================== ================================================

Some points are measured only in part. The read error bins are sampled on
any error response, wherever it falls in the frame, and the size and command
bins of ``cg_flush`` count the flush without the reads in flight.
``top_size_change`` and ``top_flush`` wait up to 5000 cycles for a read to be
outstanding before the change, log the number, and go on without one if none
is. The goals of ``seq_slow_ack`` are four starts of frame held on a busy
context and eight frames with four references, so only ``top_slow_write``
measures the wait for a slot.

Two points are set up by the stimulus and not measured. ``top_aw_hold`` and
``top_w_hold`` hold AWREADY or WREADY low for 3 x B x W + 2000 cycles in
frame 2. The DMA testbench prints the largest
numbers of reads and writes outstanding and fails only when they exceed 32
and 16, so reaching those numbers is not checked.

``make coverage`` runs every listed test except the throughput runs
(``top_tput_*`` and ``cmp_tput_*``), which ``COVERAGE_FILTER`` in ``dv/coverage/coverage.mk``
leaves out. It fails when a bin has no hit, unless the bin is listed with its
reason in ``dv/coverage/unhit_bins.txt``. A listed bin is reported and does
not fail the run, a listed bin that is hit is reported so that its line can
be removed, and a line that names no bin fails the run. The file lists no
bin at present. A missed goal fails its test, and so fails ``make test`` and
``make coverage``. It is not a failed ``RESULT`` line, so no known-issue
entry excuses it (section 1).
Line and branch coverage are measured by the same target.

7 Known Issues
==============

The list below gives the tests that fail against the present build, and the
weaknesses of the motion tests.

1. At the reset PENALTY of 8 the model puts 92.2% of the counted blocks of
   the test phantom (1329 of 1442) and 92.6% of the rotation and zoom
   phantom (3028 of 3269) within a quarter pixel at 8x8 blocks, below the
   target of 95% (``make penalty-sweep``, section 5.2). At 16x16 the figures
   are 98.6% (345 of 350) and 96.8% (767 of 792). The block is compared with
   the model bit for bit, so ``top_motion_accuracy_b8`` and
   ``top_motion_accuracy_zoom_b8`` fail on their figures with a design that
   follows the specification, and both are listed in
   ``dv/tests/known_issues.txt``. No PENALTY from 0 to 64 reaches 95% at 8x8
   on both phantoms, with the 4 x 4 or the 8 x 4 support. The target of the
   specification's section 10 stands.
2. The 16x16 figure reaches 95% on the test phantom and on the rotation and
   zoom phantom only. On the fine texture (section 5.2) the model gives 90.0%
   on the draw of ``top_motion_accuracy_fine_b16`` and 71.4% to 98.6% over
   ten draws (``make fine-texture``), and on the natural texture of
   ``model_accuracy`` 88.8% (``make penalty-sweep``). The misses come from
   the coarse search on the 4 x 4 averaged frames, which the block follows
   bit for bit, so ``top_motion_accuracy_fine_b16`` fails on its figure and
   is listed in ``dv/tests/known_issues.txt``. The target of the
   specification's section 10 stands.
3. ``speckle_motion.hex`` holds six frames, so only two frames with four
   references enter the speckle figure with motion.
4. The motion-accuracy figure leaves out partial blocks and blocks whose true
   match reaches outside the frame (section 5.2). Vectors at the borders are
   checked against the model only, in ``top_motion_borders``.
5. ``top_scene_cut`` expects the cut on frame 3 of ``scene_cut.hex``. The
   test also checks that the model declares it there, so a change of the
   phantom or of the exclusion rule shows as a test failure.
6. Each throughput and conflict test runs one seed and one motion pattern, and
   the conflict tests measure one frame period each.
7. Four cover points of section 6 are reached by stimulus alone or measured
   in part, and no test fails when they are missed: the long holds of the
   output and of the write channels, 32 reads and 16 writes outstanding, and
   the reads in flight at a size change and at a flush command.
8. The filter figures of section 5.4 are judged at settings that this plan
   chooses, because the specification gives none. At THRESHOLD 64 and GAIN
   255 the step of ``top_sp_edge`` widens by 1.04 pixels, because the contrast
   across this step (about 93 levels against a residual speckle of 10 to 13
   levels) then gives an edge weight well below 256 in many windows. The
   settings that meet the target depend on the contrast of the edges and on
   the speckle, and software must choose them. That figure is reported and
   not judged.
9. The speckle and edge figures of the filter rest on one phantom each, of
   80x64 and 72x66 pixels and six frames, and only two frames of
   ``speckle_motion.hex`` have four references. ``top_sp_boundary_*``
   measures one frame size per block size, and the wait of a frame whose
   ENABLE or WIDTH differs from the previous one is checked only through the
   output pixels.
10. In pass-through the filter testbench compares TREADY with the input only
    while TVALID is high. After a frame with the filter on, the first pixel of
    a disabled frame may wait, and the longest wait is reported (5 cycles in
    ``spatial_changes_s1``) but not bounded, because the specification gives
    no bound. The rule that the filtered output comes from flip-flops is
    checked only as an output that holds between clock edges.

8 Steered-Angle Compounding
===========================

8.1 Tests
---------

Compounding is checked against the reference model in every test of
``dv/tests/compound.list``, pixel for pixel, with the DRAM contents, STATUS,
the interrupt and the statistics bank as in the other top-level tests. The
stream source drives the steering index on the start-of-frame beat from a
value per frame, cycling through K unless a test sets it. Each test also
checks that no frame takes two references of one angle or a reference beyond
frame distance K - 1, and that ANGLE_ERR and its interrupt follow the frames
that the model flags. Frames are numbered from 0 again after a reset, so this
check finds a frame's references among the frames since the last reset only.

The table below maps each compounding feature to its tests.

============================================= =============================================
Feature                                       Tests
============================================= =============================================
Steady state at K = 2, 3, 4 and 5             ``cmp_steady_k2`` to ``cmp_steady_k5``
Sequence break in mid-stream                  ``cmp_break_k2`` to ``cmp_break_k5``
Index of K or more                            ``cmp_index_high_k2`` to ``cmp_index_high_k4``
Change of K between frames, to and from 1,    ``cmp_k_change`` (K = 3, 1, 5, 2, 1, 4) and
with the previous frame's tail in flight      ``cmp_k_change_k3`` (K = 2, 3, 5, 3, 1, 3),
                                              each set committed in mid-frame
Write error on one frame's slot               ``cmp_write_error_k3``, ``cmp_write_error_k5``
Read error on one angle's reference           ``cmp_read_error_k3``
Scene cut with compensated matching           ``cmp_scene_cut_k3``
Flush, size change                            ``cmp_flush_k3``, ``cmp_size_change_k4``
Malformed frames                              ``cmp_malformed_short_k3``,
                                              ``cmp_malformed_tuser_k5``,
                                              ``cmp_malformed_extra_k2``
Reset in mid-frame, access in the first       ``cmp_reset_k3``
cycle after reset
Output TREADY at 70%, held low for longer     ``cmp_stall70_k3``, ``cmp_sink_hold_k5``
than a line
64x64 at a search range of 16, K = 5          ``cmp_square64_k5``
HISTORY_DEPTH 1 to 5 at K = 5                 ``cmp_history_k5_s323``, ``_s324``
Spatial filter on                             ``cmp_spatial_k3``, ``cmp_spatial_k5``
Random sets with K, indices and breaks drawn  ``cmp_random_s327`` to ``_s330``
Steered phantom, no scene cut                 ``cmp_phantom_k3``, ``cmp_phantom_k5``,
                                              ``cmp_phantom_sub_k3_b8``, ``_k5_b8``
============================================= =============================================

With K of 2 or more the confidence test sees the level-compensated SAD, so
a new scene that differs from the old one mostly in level is not a cut.
``cmp_scene_cut_k3`` runs ``scene_cut.hex``, whose second scene is about 26
dB darker, and checks that no frame is a cut and that every frame keeps
references at frame distances up to K - 1. It then runs
``scene_cut_content.hex`` (``dv/scripts/make_phantoms.py``), whose frame 3
changes from speckle to smooth tissue at about the same mean level, and
checks the cut on frame 3 and the references of the frames after it as for
``top_scene_cut``. Both run frame by frame, with STATS word 69 and STATUS
read after each frame, and then back to back.

The random test writes a register set only while the source is idle or
inside the last frame it holds, so no write meets a start of frame that
waits for its slot.

The model's mean, its choice of references and statistics word 71 are
checked independently by ``make test-model``. ``dv/scripts/check_model.py``
runs the model on the steered phantoms of ``dv/tests/cases`` at their own K,
with 16x16 blocks at HISTORY_DEPTH 5 and 8x8 blocks at HISTORY_DEPTH 2, and
recomputes every output pixel with NumPy from the model's kept vectors with
the rounding floor((2S + n) / (2n)).

8.2 Steered phantom
-------------------

``dv/scripts/make_phantoms.py`` writes four steered sequences of 10-bit
samples, at K = 3 (136x80 pixels, 8 frames) and K = 5 (184x80 pixels, 12
frames). Frame n is fired at index n mod K. Each angle has a bright reflector
16 pixels wide and a band 16 pixels wide behind it, darkened by 12 dB and
slanted by 0.1 pixel a line per angle step. The reflectors sit 26 pixels
apart in order of slant, so no pixel outside a reflector is shadowed in more
than one angle. Only the band of the frame's own angle is drawn.

============== ============================================================
Sequence       Content
============== ============================================================
``steered3``,  Three uniform layers with new Rayleigh speckle per frame,
``steered5``   moving one whole pixel right per frame
``steered3_``  Shared smooth texture with 3% noise, moving 0.25 pixel right
``sub``,       and 0.5 pixel up per frame
``steered5_``
``sub``
============== ============================================================

8.3 Figures
-----------

The figures are measured by ``make test-model`` on the model, which the block
must match bit for bit in ``cmp_phantom_*``. They are taken on the frames with
a full set of K - 1 references, at full weight and a search range of 8, and
leave out 16 pixels at each frame edge, where warped candidates fall outside
the frame. The speckle figure is the smallest ratio of input to output
standard deviation over the uniform layers, away from every reflector and
band. The shadow figure is the band's depth below the pixels up to 6 pixels
beside it in the output, over the same depth in the frame that casts it. The
registration figure counts inner blocks with a vector to t-1 within a quarter
pixel of the true shift, inside a band (half the block or more) and clear of
every band and reflector.

The table below gives each figure, its measured value and its limit.

============================================== ========================== ========== ========
Figure                                         Run of ``make test-model`` Measured   Limit
============================================== ========================== ========== ========
Speckle, K = 3                                 ``steered3/steered16``     1.73       1.56
Speckle, K = 5                                 ``steered5/steered16``     2.28       2.01
Shadow depth kept, K = 3                       ``steered3/steered16``     0.369      0.417
Shadow depth kept, K = 5                       ``steered5/steered16``     0.240      0.250
Registration outside the bands, K = 3, 16x16   ``steered3_sub/steered16`` 21 of 21   Reported
Registration inside the bands, K = 3, 16x16    ``steered3_sub/steered16`` 0 of 23    Reported
Registration outside the bands, K = 3, 8x8     ``steered3_sub/steered8``  234 of 370 Reported
Registration inside the bands, K = 3, 8x8      ``steered3_sub/steered8``  15 of 99   Reported
Registration outside the bands, K = 5, 16x16   ``steered5_sub/steered16`` 33 of 33   Reported
Registration inside the bands, K = 5, 16x16    ``steered5_sub/steered16`` 7 of 33    Reported
Registration outside the bands, K = 5, 8x8     ``steered5_sub/steered8``  391 of 567 Reported
Registration inside the bands, K = 5, 8x8      ``steered5_sub/steered8``  26 of 155  Reported
============================================== ========================== ========== ========

The throughput and latency runs of section 5 are repeated at K = 3 and 5 with
the filter off, in ``cmp_tput_512x512_b16_k3``, ``_b8_k3``, ``_b16_k5``,
``_b8_k5`` and ``cmp_tput_2048x128_b16_k3``, ``_b8_k3``, ``_b16_k5``,
``_b8_k5``, against the limits of section 5.

8.4 Cover points
----------------

The covergroups ``cg_compound``, ``cg_mean`` and ``cg_offset`` of
``dv/tb/vtnr_coverage.svh`` are sampled from the model's record of every
frame compared. The table below lists them.

====================================== ==================================== ================================================
Cover point                            Reached by                           Measured by
====================================== ==================================== ================================================
Every K                                ``cmp_steady_*``, ``cmp_k_change``   Bins ``k1`` to ``k5`` of ``cp_angles``
Every kind of break at K of 2 or more  ``cmp_break_*``,                     Bins of ``cp_event`` crossed with K:
                                       ``cmp_index_high_*``,                in step, sequence break, index of K or more,
                                       ``cmp_k_change*``, ``cmp_random_*``  change of K
Every count n of the mean              ``cmp_steady_*``, ``cmp_read_error`` Bins ``n1`` to ``n5`` of ``cg_mean``
                                       ``_k3``
Level offsets of both signs            ``cmp_phantom_*``, ``cmp_steady_*``  Bins of ``cg_offset`` (fine and composer
                                                                            offsets)
====================================== ==================================== ================================================

8.5 Known issues
----------------

1. The figures are measured on the model. The block's outputs on the same
   phantoms are compared with the model in ``cmp_phantom_*``, so they hold
   for the block only where those tests pass.
2. Every compounding test passes on this build. The vector differences of
   earlier builds near the last block row and column, and in
   ``cmp_scene_cut_k3``, were the reference model's coarse SAD, which wrapped
   where a compensated reference sample fell below zero. The coarse unit
   tests ``coarse_edge_b8_k3_s50`` and ``coarse_edge_b16_k5_s51`` drive such
   samples on near-black frame edges.
3. A new scene that differs from the old one mostly in level is not declared
   a cut while compounding, because the confidence test sees the compensated
   SAD. ``cmp_scene_cut_k3`` checks this on ``scene_cut.hex`` and checks the
   cut on a change of content on ``scene_cut_content.hex`` (section 8.1).
4. A block or coarse support that crosses a band's edge holds an edge that
   the other angles lack, and the coarse support of 8x8 blocks is wider than
   the block. Level compensation removes a uniform offset only, so most
   blocks inside a band register to a wrong vector (0 of 23 at 16x16 and 5
   of 99 at 8x8 for K = 3, section 8.3). Their references are still of other
   angles, so the shadow is still filled, and the shadow figure is met.
5. ``cg_offset`` samples the fine and composer offsets, and the coarse
   offsets per candidate are not sampled.
