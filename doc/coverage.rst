==========================
Villach-TNR Code Coverage
==========================

1 Design
========

Coverage of the block is taken from the simulator's own coverage tool
(``verilator_coverage``) over every test of the two-state lists
(``dv/tests/*.list``) except the throughput runs (``top_tput_*`` and
``cmp_tput_*``), which run the configurations of shorter tests on frames of
512x512 and 2048x128 and are left out by ``COVERAGE_FILTER``. ``make test``
runs them on a second build of the top-level testbench without coverage
(``TEST_PLAIN``), which runs about a fifth faster, and builds every bench with line
coverage, which also gives the branch points, and with user coverage, which
records the covergroups of the top-level, tile cache and spatial filter
testbenches, and
every test writes its own data file. The files are merged, and the figures
are the tool's own totals of the merged data, read once per coverage type
with its type filter.
The four-state list is not part of the measurement.

The table below gives the figures and their targets.

=========== ================================================== ============
Figure      Counted by the tool                                Target
=========== ================================================== ============
Line        Line points: each block of statements, each case   90% over the
            item and each function body                        block
Branch      Branch points: each side of an if, written or not, 90% over the
            and of a ``?:``                                    block
Covergroup  Bins of the testbench covergroups (section 4)      Every bin hit
=========== ================================================== ============

A point counts once however many instances hold it, and the counts of every
bench are added, so a point reached by a unit testbench counts for the top
level too. The tool also reports each design unit, with one row for each
parameter specialization of a module, and the run prints these rows.
Continuous assignments and code removed by elaboration carry no point. The
RAM wrappers place their macro tiling under ``ifdef SYNTHESIS``, so it is
neither simulated nor measured, and the RAM models take its place.

2 Running
=========

``make coverage`` uses the benches, logs and data files that ``make test``
left in ``$(BUILD)/sim``. A test whose last run there used the same command
and the same bench binary is taken as it stands, because its data file would
come out the same, and every other test is built and run again with
``COVERAGE_JOBS`` parallel jobs (``JOBS`` by default). Extra plusargs for
every test can be given in ``COVERAGE_PLUSARGS``, and none are given by
default. The reports are written into ``$(BUILD)/coverage``.

The table below lists the outputs.

===================== =========================================================
File                  Content
===================== =========================================================
merged.dat            Merged coverage data
report_line.txt       The tool's line report: total, hierarchy and design units
report_branch.txt     The same for branch points
report_covergroup.txt The same for covergroup bins
annotated/            Sources annotated by the tool, missed points marked
data/, logs/          Data file and log of each test, in ``$(BUILD)/sim``
===================== =========================================================

The run fails when a bench does not build, when a test fails or leaves no
data file, when the merge or a report cannot be made, when a report holds a
line that is neither a heading, a name, a figure nor a tool note, when a
total is missing, when the line or branch total is below 90%, and when a
covergroup bin has no hit. A failing test of ``dv/tests/known_issues.txt`` is
excused only by the rule of ``doc/verification_plan.rst`` section 1, which the
test runner applies too. A failing test stops on ``$fatal`` before its data
file is written, so an excused known-issue test is listed as not counted.

3 Exclusions
============

Exclusions are lines of ``dv/coverage/coverage.vlt``, a configuration file
given to coverage builds only, each with its reason beside it. The table
below lists them.

================================= =============================================
Excluded                          Reason
================================= =============================================
``dv/*``                          Testbenches and models, not design code
The simulator's ``std`` package   Not design code
================================= =============================================

The simulator counts an if or case arm, or a function body, whose only
statement is a ``return`` as never taken. A three-item case on a two-bit
selector in a function, with every item taken, gave a count of zero on every
item while the function's own point counted every call. The functions of the
design that had such arms (``clamp_pos`` in ``vtnr_cache_port.sv`` and
``vtnr_cache_post.sv``, ``times_fraction`` in ``vtnr_warp_interp.sv``,
``block_pixels`` and ``depth_mask`` in ``vtnr_pkg.sv``) now assign a result
variable in each arm and return it once, so no arm is excluded.

Code under ``ifndef SYNTHESIS`` (assertion helper registers and blocks) is
not excluded and counts like any other code. The defaults of the state cases
in ``vtnr_input.sv`` and ``vtnr_seq.sv`` are not excluded either.

Bins that no listed test reaches yet are listed, each with its reason, in
``dv/coverage/unhit_bins.txt``. The run reports them and does not fail on
them, in the way ``dv/tests/known_issues.txt`` treats a failing test. A listed
bin that is hit is reported so that its line can be removed, and a line that
names no bin fails the run.

4 Cover Points
==============

The cover points of the top-level testbench are covergroups of the class
``vtnr_coverage`` (``dv/tb/vtnr_coverage.svh``), sampled by
``dv/tb/tb_coverage.svh``. Those of the tile cache testbench are covergroups
of its class ``Coverage`` in ``dv/unit/cache/tb_cache.sv``, and those of the
spatial filter testbench are in ``dv/unit/spatial/tb_spatial.sv``. The tool counts
their bins. Plain coverpoints and plain crosses are used because the simulator
ignores ``binsof`` and returns zero from ``get_coverage()``.

The table below lists the covergroups, their bins and where each is sampled.

===================== ==================================== =====================
Covergroup            Bins                                 Sampled from
===================== ==================================== =====================
``cg_config``         DEPTH 8, 10, 12 and 16, both block   The model's record of
                      sizes, RANGE 4 to 16, HISTORY 1 to   every frame
                      5, and one bin for each size class:
                      64x64, a size that is not a
                      multiple of the block size, a width
                      of 8 mod 16 at 8x8 blocks, and a
                      large frame (a side of 1024 or
                      more, or at least 512x512 pixels)
``cg_shape``          The seven malformed shapes of        Accepted input beats
                      ``vtnr_scene.svh``
``cg_read_error``     Read ID (references 1 to 4,          Every R beat with
                      decimated band, field band),         SLVERR or DECERR
                      response, and their cross
``cg_write_error``    Write ID (frame, decimated, field)   Every B response with
                      and response                         SLVERR or DECERR
``cg_flush``          Flush by command, size change,       The model's frame
                      depth or block-size change,          records and the CTRL
                      malformed previous frame, base       writes
                      change, scene cut
``cg_hold``           Start of frame held by ENABLE low,   The input stream and
                      no committed set, slot not free      the register shadow
``cg_read``           Cache read kind (hit, pending hit,   Every read of the
                      miss), port (estimator, warp) and    cache testbench
                      their cross, poison (none, burst,
                      slot row, both), stall on a pending
                      tile, position outside the frame
                      (none, columns, line)
``cg_post``           Post taken at once, on a full        Every post of the
                      table, on exhausted slots or after   cache testbench
                      another wait, poster (composer,
                      fine estimator), window border
                      (none, left, right, top, bottom)
``cg_refill``         Refill that waited for a commit,     Every refill of the
                      refill error, refetch of a tile      cache testbench
``cg_spatial``        Filter ENABLE, and with it set:      The model's record of
                      STRENGTH 0, between and 256,         every frame
                      THRESHOLD 0, between and 65,535,
                      GAIN 0, between and 255, each depth
``cg_spatial_change`` Frame boundary with the filter on    Every start of frame
                      and unchanged, ENABLE set, ENABLE    after the first
                      cleared, WIDTH changed with the
                      filter on and with it off
``cg_output_hold``    Output TREADY held low for longer    The output stream
                      than a line, with the filter off
                      and on
``cg_spatial_pixel``  Direction chosen, edge weight k at   Every output pixel of
                      0, between and 256, and their        the filter testbench
                      cross, window column and line
                      (first, second, inner, second last,
                      last) and their cross
``cg_spatial_frame``  STRENGTH, THRESHOLD and GAIN at      Every frame of the
                      their ends and between, ENABLE,      filter testbench
                      entry (after reset or idle, over
                      the earlier frame's last lines,
                      after a change of ENABLE or WIDTH,
                      behind an equal frame)
===================== ==================================== =====================

The rules below decide a bin where the sample is not a plain value.

* A shape is read from the accepted beats as the block sees them. A line
  ended by TLAST short of the width is a short line, one ended at exactly
  twice the width is a missing TLAST, and any other line past the width is a
  long line. A TUSER beat inside a frame at the start or the middle of a line
  is an early TUSER of that kind. Beats between frames are extra lines after
  a frame, and a mid-frame start before the first frame since reset.
* A flush cause other than the scene cut is counted only for a frame that the
  model flushed before it. A FLUSH write counts for the next frame to begin.
  The scene cut counts for the frame after a frame with a cut.
* A hold is a TUSER beat with TREADY low while every begun frame has closed.
  ENABLE low is checked first, then no committed set (no frame begun since
  reset and no accepted commit), then a busy slot, which is counted only once
  six frames have begun.

5 Results
=========

The figures below were measured by ``make coverage`` on a clean copy of this
RTL and tests, after ``make test`` of ``.ci/run`` had run there with eight
jobs. Of the 241 tests, 240 wrote data, all of them taken from the runs of
``make test``. The one without data is ``top_motion_accuracy_b8``, which fails
as a known issue, so its points are not counted.

The table below gives the totals.

=========== ================= ======= ========
Figure      Points hit        Percent Target
=========== ================= ======= ========
Line        2902 / 2958       98.1    90
Branch      4296 / 4346       98.8    90
Covergroup  106 / 106 bins    100.0   Every bin
=========== ================= ======= ========

The table below lists the design units below 90%, as the tool reports them.

=============================== ====== =========== =========
Design unit                     Figure Points hit  Percent
=============================== ====== =========== =========
``vtnr_composer_front``         Line   147 / 174   84.5
``vtnr_fifo`` (W=1f, D=6)       Line   16 / 18     88.9
``vtnr_fifo`` (W=1f, D=6)       Branch 29 / 36     80.6
``vtnr_fifo`` (W=4, D=1)        Branch 10 / 12     83.3
``vtnr_cache_post``             Branch 32 / 36     88.9
``vtnr_seq_sched``              Branch 19 / 24     79.2
=============================== ====== =========== =========

The bins include the covergroups of the cache testbench (``cg_post``,
``cg_read`` and ``cg_refill``). Every bin was hit, so
``dv/coverage/unhit_bins.txt`` lists none.

The missed points of the units above were read in the annotated sources of
the same data. The 27 line points of ``vtnr_composer_front`` are the arms of
its three clamp functions, each of which ends in ``return``, and the tool
counts no line point in such an arm. A copy of the unit with the result
assigned instead counted all of them in the composer tests, although only
``composer_lost_start`` makes the predictor clamp act. Its one missed branch
is hit in the composer and top-level benches and missed in the formal-unit
bench, which holds the reference slot at 0. The four branch points of
``vtnr_cache_post`` are clamps of the post window that a legal post never
reaches (at most three strips and four tile rows, which ``a_window_strips``
and ``a_window_rows`` assert). The misses of ``vtnr_seq_sched`` and of the
FIFO with W=1f and D=6 are all in the formal-unit bench, which ties the row
and block-sum inputs low, and both are at 100% in the sequencer and
top-level benches. No test was added for these points.

6 Known Issues
==============

* The slot bin of ``cg_hold`` counts every start of frame held with ENABLE
  high and a committed set once six frames have begun, so a hold for another
  reason in that state is counted as a busy slot.
* Shapes are read from the stream. A missing TLAST on the last line of a frame
  also counts as extra lines, and the size is taken from the size register,
  which matches the committed size only while the tests commit before each
  size change.
* Frame records are taken from the scoreboard's DRAM queue, so a frame closed
  by the end of input after the last clock edge of a test is not sampled.
* The clamp functions of ``vtnr_composer_front`` end each arm in
  ``return``, so their lines are counted as missed (section 5). They were
  not rewritten, because the netlist of this RTL had already been laid out
  and proved.
* The cache testbench's hits of the post-window clamps at REF 1 to 3 come
  from registers that are not reset and are read before the first post, so
  they change with the random start values and do not show that a legal
  post reaches them.
* Code under ``ifndef SYNTHESIS`` is counted, the synthesis view of the RAM
  wrappers is not simulated, and expression and toggle coverage are not
  measured.
