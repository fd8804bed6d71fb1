==========================
Villach-TNR Code Coverage
==========================

1 Design
========

Line and branch coverage of the RTL is measured over every test of the
two-state lists (``dv/tests/*.list``). ``make coverage`` builds each
testbench with Verilator line coverage, which also gives the branch points,
and with user coverage, runs every listed test into a data file of its own,
merges the files with ``verilator_coverage`` and reports every file of
``rtl/*.sv`` and the total. The four-state list is not part of the
measurement. The target is 90% of lines and 90% of branch arms over the
whole block.

The table below defines the two figures.

=========== ============================================ =========================
Figure      Counted item                                 Hit when
=========== ============================================ =========================
Lines       Source line inside a line or branch point    A point holding the line
                                                         has a count above zero
Branch arms Each arm of an if, written or not, each arm  The arm's count is above
            of an if-else chain, each case item with     zero
            its default, each side of a ``?:``
=========== ============================================ =========================

Counts of one point are summed over instances and testbenches, so a line
reached by a unit testbench counts for the top level too. Continuous
assignments and code removed by elaboration (generate branches not built,
arms under a constant condition) carry no point. ``vtnr_pkg.sv``,
``vtnr_dma_pkg.sv``, ``vtnr_dma.sv`` and the two RAM wrappers have no point
for that reason. The RAM wrappers place their macro tiling under
``ifdef SYNTHESIS``, and simulation uses the RAM models instead, so the
tiling, row select and read hold of the wrappers are neither simulated nor
measured. No testbench holds a covergroup or a cover property, so user
coverage adds no point.

2 Running
=========

``make coverage`` writes everything into ``build/coverage``. The bench with
the most tests is built first, the tests of a bench start as soon as its
build ends, and each bench runs its tests longest first by the durations of
the previous run. ``make coverage-report`` reports again from the data and
logs of the last run.

The table below lists the outputs.

================== ========================================================
File               Content
================== ========================================================
report.txt         Figures per file, exclusions, missed points, tests
scenarios.txt      Scenario cover points seen in the test logs (section 6)
merged.dat         Merged coverage data
data/, logs/       Data file and log of each test
source/            The ``rtl/*.sv`` files as built, with commit and state
durations.txt      Test durations, used to order the next run
================== ========================================================

The run fails when a bench does not build, when a bench was built from an
``rtl`` file other than the copy in ``source/``, when a test outside
``dv/tests/known_issues.txt`` fails or leaves no data file, when the merge
fails, when an exclusion is malformed or matches no point, when a log lacks
the summary lines that section 6 reads, or when either figure is below 90%.
A failing test writes no data file, because the simulator stops on
``$fatal`` before writing, so a failing known-issue test is listed as not
counted.

3 Exclusions
============

Exclusions are kept in ``dv/coverage/exclusions.txt`` with a reason on each
line, and ``dv/coverage/report.py`` applies them. The table below lists them
with the points each removed in the measurement of section 4.

=================================== ====== ====================================
Exclusion                           Points Reason
=================================== ====== ====================================
``ifndef SYNTHESIS`` in every file  54     Assertion helper registers and
                                           functions, not built by synthesis
Arms whose only statement is a      10     Counted as never taken even when
``return``                                 they run, see below
Default of the ``vtnr_input`` state 1      Every ``state_e`` value has its own
case                                       item and the register holds only
                                           encoded values after reset
Default of the ``vtnr_seq`` state   1      As above for ``seq_state_e``
case
=================================== ====== ====================================

Verilator 5.052 counts an if or case arm whose only statement is a
``return`` as never taken. A four-item case on a two-bit selector in a
function, with every item taken, gave a count of zero on every item. The ten
points are therefore unmeasured rather than covered. Six are the clamp arms
of ``clamp_pos`` in ``vtnr_cache_port.sv`` and ``vtnr_cache_post.sv``, whose
windows off the frame edge are seen in the tile-cache logs (section 6). Four
are the items of ``times_fraction`` in ``vtnr_warp_interp.sv``, of which
items 1 to 3 cannot be reached while every vector is zero.

4 Results
=========

The figures below were measured by ``make coverage`` on the working tree at
commit ``6ec594c`` with local changes in ``rtl/vtnr_dma_rd.sv``,
``rtl/vtnr_input.sv`` and ``rtl/vtnr_linebuf.sv``, over 99 tests, every one
of which passed. The RTL was being edited while the measurement ran, so the
figures hold for those sources, which ``build/coverage/source`` keeps.

The table below gives the figures per file.

=========================== ============= ======= =========== =======
File                        Lines         Line %  Arms        Arm %
=========================== ============= ======= =========== =======
vtnr_blend.sv               22 / 22       100.0   9 / 9       100.0
vtnr_cache.sv               10 / 10       100.0   4 / 4       100.0
vtnr_cache_port.sv          72 / 72       100.0   36 / 36     100.0
vtnr_cache_post.sv          34 / 34       100.0   14 / 14     100.0
vtnr_confidence.sv          63 / 64       98.4    20 / 21     95.2
vtnr_dma_arb.sv             20 / 20       100.0   6 / 6       100.0
vtnr_dma_pool.sv            24 / 24       100.0   10 / 10     100.0
vtnr_dma_rd.sv              57 / 57       100.0   25 / 25     100.0
vtnr_dma_slice.sv           22 / 22       100.0   10 / 10     100.0
vtnr_dma_split.sv           25 / 25       100.0   11 / 11     100.0
vtnr_dma_wr.sv              43 / 43       100.0   22 / 22     100.0
vtnr_emitter.sv             94 / 94       100.0   39 / 39     100.0
vtnr_field_join.sv          3 / 3         100.0   0 / 0       n/a
vtnr_field_writer.sv        31 / 31       100.0   24 / 24     100.0
vtnr_fifo.sv                24 / 24       100.0   15 / 15     100.0
vtnr_fifo_ram.sv            35 / 35       100.0   28 / 28     100.0
vtnr_filter.sv              82 / 82       100.0   21 / 21     100.0
vtnr_input.sv               265 / 270     98.1    110 / 114   96.5
vtnr_input_bsum.sv          42 / 42       100.0   20 / 20     100.0
vtnr_input_dec.sv           59 / 59       100.0   27 / 27     100.0
vtnr_linebuf.sv             32 / 32       100.0   15 / 15     100.0
vtnr_median.sv              74 / 74       100.0   21 / 21     100.0
vtnr_ram_1r1w_model.sv      5 / 5         100.0   4 / 4       100.0
vtnr_ram_sp_model.sv        6 / 6         100.0   4 / 4       100.0
vtnr_ref_cache.sv           115 / 115     100.0   46 / 46     100.0
vtnr_regs.sv                130 / 130     100.0   53 / 53     100.0
vtnr_seq.sv                 173 / 173     100.0   80 / 80     100.0
vtnr_seq_check.sv           30 / 30       100.0   14 / 14     100.0
vtnr_seq_sched.sv           26 / 26       100.0   11 / 11     100.0
vtnr_seq_slots.sv           62 / 62       100.0   27 / 27     100.0
vtnr_stats.sv               135 / 135     100.0   67 / 67     100.0
vtnr_top.sv                 3 / 3         100.0   0 / 0       n/a
vtnr_warp.sv                186 / 186     100.0   76 / 76     100.0
vtnr_warp_interp.sv         23 / 23       100.0   8 / 8       100.0
vtnr_warp_load.sv           89 / 90       98.9    42 / 43     97.7
vtnr_writeout.sv            63 / 63       100.0   37 / 37     100.0
**Total**                   2179 / 2186   99.7    956 / 962   99.4
=========================== ============= ======= =========== =======

Both figures meet the 90% target, and no file is below it. The figures say
that a line or arm ran, not that its result was checked, and they count
neither expressions nor toggles.

5 Missed Points
===============

The table below lists every point that no test reached, with the stimulus
that would reach it. Line numbers are those of the measured sources.

======================== ========== ==========================================
Point                    Lines      Would be reached by
======================== ========== ==========================================
``vtnr_confidence.sv``   166-167    A block whose SAD excludes reference 0.
SAD exclusion of                    Descriptors carry no SAD until the
reference 0                         estimators exist, so no present test can.
``vtnr_input.sv`` long   421        A line longer than the width on the last
last line ended by                  line of a frame, whose dropped tail ends
TLAST in the drop state             with TLAST. ``top_malformed_long`` draws
                                    the long line at random and did not
                                    draw the last line.
``vtnr_input.sv`` TUSER  422-427    A start of frame inside the dropped tail
while dropping a long               of a long line, both on the last line
line                                and above it. No scene shape combines
                                    the two.
``vtnr_warp_load.sv``    228        A block row that crosses the end of the
line-buffer ring wrap               48-line ring. Rows start at multiples of
                                    B, so it needs a change from B = 8 to
                                    B = 16 after an odd count of 8-line rows
                                    since reset.
======================== ========== ==========================================

6 Scenario Cover Points
=======================

``dv/coverage/scenarios.py`` reads the logs of the run. Top-level points
come from the INFO lines of ``dv/tb`` (commit, malformed frame, error range
and flush lines) and count only in a test whose closing line shows at least
one compared frame. Unit points come from the summary lines of the
sequencer, DMA and tile-cache testbenches. A committed register set is
counted as seen even if the test ran few frames in it. The table below gives
the results of the run of section 4, with 70 of 72 points reached.

======================================== ======= =============================
Cover point                              Result  Tests (examples)
======================================== ======= =============================
Both block sizes                         Hit     ``top_tput_*``, ``top_random_*``
Depths 8, 10, 12 and 16                  Hit     ``top_random_*`` and others
History 1 to 5                           Hit     ``top_random_*`` and others
Search ranges 4 to 16, each              Hit     ``top_commit_overlap`` (4),
                                                 ``top_random_s11`` (12)
Odd block count at 8x8                   Hit     ``top_odd_sizes``
Each of the seven malformed shapes       Hit     ``top_malformed_*``
Read error, SLVERR and DECERR            Hit     ``top_read_error_*``
Write error, SLVERR and DECERR           Hit     ``top_write_error_*``
Flush command at the top level           Hit     ``top_random_s16``, as
                                                 ``top_flush`` logs no line
Scene cut at the top level               Not hit No test, estimators missing
Flush by request, size, base,            Hit     ``seq_flush``, ``seq_random_*``
malformed frame and extra lines
Scene-cut drop with SCENE_CUT event      Hit     ``seq_fast_*``, ``seq_random_*``
Frames with 0 to 4 references            Hit     ``seq_*``
Start of frame held by enable, config,   Hit     ``seq_enable``, ``seq_commit``,
slot reference, slot read, tag,                  ``seq_ctx_busy``,
decision and drain                               ``seq_scene_cut`` and others
Start of frame held by slot writes       Not hit ``seq_slow_ack`` does not reach it
Read error, write error, refused         Hit     ``seq_random_*``, ``seq_reset_*``
commit, reset with traffic (sequencer)
Failed read and write bursts             Hit     ``dma_random_*``
32 reads and 16 writes outstanding       Hit     ``dma_clean``, ``dma_random_*``
DMA reset with traffic in flight         Hit     ``dma_reset_s5``, ``s6``
Cache read waiting on a commit           Hit     ``cache_*``
Cache window off the frame in x and y    Hit     ``cache_*``
Poison by failed burst and failed slot   Hit     ``cache_*``
Late slot failure                        Hit     ``cache_late_fail_s7``
======================================== ======= =============================

The top-level testbench prints no line for a start of frame that waits for a
slot, a size change with reads in flight, an output held for longer than a
row or a write channel held for a block row, so those points of the
verification plan cannot be read from the logs and are not in the table.

7 Run Time
==========

The run of section 4 took 6.0 minutes with 8 jobs, the last build ending
after 3.2 minutes. The machine was shared with other builds during the run.
An earlier run under a load average near 20, before builds and tests were
overlapped, took 22.5 minutes. The limit is 20 minutes on 8 cores.

8 Known Issues
==============

* Arms whose only statement is a ``return`` cannot be measured (section 3).
* The SAD exclusion, the fractional warp weights and a scene cut at the top
  level are not reached, because the estimators do not exist yet.
* Three input-stage arms and the line-buffer ring wrap in the warp loader are
  not reached by any present test (section 5).
* The start-of-frame hold on slot writes is not reached in the sequencer
  testbench.
* The synthesis branch of the RAM wrappers is not simulated (section 1).
