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
repair, blend and motion search directly.

The hardest units also have testbenches of their own, each with its own
reference written from the unit contracts in ``doc/microarchitecture.rst``.
Every test is self-checking, runs on a fixed seed and ends with one line
``TEST PASSED`` or ``TEST FAILED``. Tests are listed in ``dv/tests/*.list``
and run by ``make test``, which closes with a line ``N passed, N failed``.
A test that fails on the present design stays in its list and is named, with
its reason, in ``dv/tests/known_issues.txt``, which keeps it from failing
the run.

2 Testbenches
=============

The table below lists the testbenches.

=============== ================== =================================
Testbench       Files              Scope
=============== ================== =================================
Top level       ``dv/tb``          The block at its ports, the
                                   reference model, the DRAM model
Sequencer       ``dv/unit/seq``    Slots, holds, history, flush,
                                   commit check, scheduler
DMA             ``dv/unit/dma``    Requesters against the DRAM model
Tile cache      ``dv/unit/cache``  Windows, misses, commit waits,
                                   poison
Median          ``dv/unit/median`` Insert stages against a sort
DRAM model      ``dv/unit/dma``    Self-check of the memory model
Model scenarios ``dv/model``       Hand-worked outcomes of the model
=============== ================== =================================

The top-level testbench is class based: an APB4 driver, a stream source with
random TVALID gaps and every malformed shape, a stream sink with random
TREADY and a stability check, a monitor that passes every accepted beat and
register write to the model, a scoreboard, a performance monitor, and a cycle
watchdog. The DRAM model (``dv/common/vtnr_axi_mem.sv``) has a set read
latency, random ready on AR, AW and W, random gaps on R and B, reordering and
interleaving across IDs, error injection by address range and protocol
checks of its own. ``dv/tb/README.rst`` lists every top-level test.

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
Malformed frames                              ``top_malformed_*``
Sizes off the block grid, odd 8x8 block count ``top_odd_sizes``, ``top_width_8mod16``
Thin frames at the width and height limit     ``top_thin_wide``, ``top_thin_tall``
History, references, flush causes             ``top_size_change``, ``top_flush``,
                                              ``seq_flush``, ``seq_history``
Slot holds and commit counters                ``top_slow_write``, ``seq_slow_ack``,
                                              ``seq_slot_ref``, ``seq_read_hold``
Scene cut                                     ``seq_scene_cut``
Read errors                                   ``top_read_error_*``, ``dma_partial_err_s7``,
                                              ``cache_late_fail_s7``, ``seq_read_err``
Write errors                                  ``top_write_error_*``, ``seq_write_err``
Backpressure without loss                     ``top_sink_hold``, ``top_stall70``,
                                              ``top_aw_hold``, ``top_w_hold``
All candidates equal                          ``top_equal_candidates``
Median and blend                              ``median_*``, every top-level test
Random register sets over the whole range     ``top_random_s11`` to ``s16``,
                                              ``seq_random_s31`` to ``s36``
============================================= =============================================

5 Targets
=========

The targets are measured as the specification's section 10 defines them.
``top_tput_*`` print the raw frame period in cycles per pixel and the worst
line latency, on 512x512 and 2048x128 frames at both block sizes, with a
200-cycle read latency and AWREADY, WREADY and ARREADY each high on a random
70% of cycles. ``top_tput_stall_512x512_b16`` repeats the run with 70% random
video stalls, where the period is reported and nothing may be lost.

``top_speckle_static`` measures the speckle reduction on the phantom with
independent speckle per frame and no motion. The speckle target with
whole-pixel motion and the motion target need the estimators. The motion target counts
a block as textured when its mean absolute deviation ``DEV / B^2`` is at
least ``8 x 2^(D-8)``, D being the depth in bits.

6 Cover Points
==============

The table below lists the scenario cover points. Each is reached by the test
named beside it. Line and branch coverage are measured by ``make coverage``
(``doc/coverage.rst``).

====================================== ====================================
Cover point                            Reached by
====================================== ====================================
Both block sizes                       ``top_tput_*``, ``top_random_*``
Depths 8, 10, 12 and 16                ``top_random_*``
History depths 1 to 5                  ``top_random_*``, ``seq_history``
Every malformed shape                  ``top_malformed_*``
Extra lines after a frame              ``top_malformed_extra_lines``
Odd block count at 8x8                 ``top_width_8mod16``
Read error on a reference in mid-frame ``top_read_error_*``
Write error on a history slot          ``top_write_error_*``
Size change with reads in flight       ``top_size_change``
Flush command with reads in flight     ``top_flush``
Slot base change and its drain         ``seq_flush``
Start of frame waiting for a free slot ``top_slow_write``, ``seq_slow_ack``
All four contexts in use               ``seq_ctx_busy``
Output held low for longer than a row  ``top_sink_hold``
Write channel held low for a block row ``top_aw_hold``, ``top_w_hold``
32 reads and 16 writes outstanding     ``dma_random_*``
Refill waiting for an uncommitted row  ``cache_random_*``
====================================== ====================================

7 Not Yet Covered
=================

The coarse and fine estimators, the composer and the SAD test do not exist
yet, so no test covers motion, the SAD exclusion, a scene cut at the top
level, the speckle target on moving phantoms, the motion-accuracy target or
the worst-case read bandwidth at 8x8, range 16 and zero penalty. The model
already computes all of them behind its ``estimators_present`` switch.
