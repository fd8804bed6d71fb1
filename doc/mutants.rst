==========================
Villach-TNR RTL Mutants
==========================

1 Design
========

The mutants measure whether the testbenches notice a wrong line of RTL. Each
mutant is one line of one unit with one fault, a deliberate test bug that is
applied to a copy of ``rtl/`` and run against the test named in its row. The design
itself is never changed. Thirty lines are drawn once, 15 in control logic and
15 in the datapath, and kept in ``dv/mutants/mutants.tsv`` with the test that
must catch each. A mutant that survives gets a new test or is shown to be
equivalent, and at most two survivors can be waived with a reason.

2 Drawing
=========

2.1 Candidate lines
-------------------

``dv/mutants/draw.py`` reads every file in ``rtl/`` except the packages, the
RAM wrappers and models and ``vtnr_top.sv``, which is wiring only. A line is a
candidate when it holds an expression that one of the operators in section 2.3
can change. Module and function headers, port declarations, instance
connections, declarations, loop headers, comments, lines of ``begin`` and
``end``, and everything inside ``ifndef SYNTHESIS`` are never candidates. The
reset test ``if (!i_rst_n)`` is left out as well, because every test kills it
in the first cycles.

The unit of a file is taken from its name. All ``vtnr_dma*`` files form the
DMA unit, for example, and the FIFO files form their own unit.

2.2 Control and data
--------------------

A candidate is control when any of the following holds:

* it is the condition of an ``if`` or a case label,
* the name of its target contains a handshake, state, counter, pointer or
  enable word (``valid``, ``ready``, ``take``, ``state``, ``count``, ``ptr``,
  ``x``, ``row`` and the other words listed in the script), and no data word
  (``data``, ``pixel``, ``sum``, ``addr``, ``slot`` and the others),
* its target adds to or subtracts from itself, so it is a counter.

Every other candidate is data. A line that continues a statement takes the
class of the line that starts it.

2.3 Fault operators
-------------------

The operators in the table below are the fixed list. For each drawn line the
list is shuffled with a generator seeded from the draw seed, the file and the
line number, and the first operator that applies is used at its leftmost site.

============= ===================================================================
Operator      Change
============= ===================================================================
eq_swap       ``==`` and ``!=`` are swapped
lt_swap       ``<`` and ``>=`` are swapped
gt_swap       ``>`` and ``<=`` (as a comparison) are swapped
logic_swap    ``&&`` and ``||`` are swapped
bitwise_swap  binary ``&`` and ``|`` are swapped
add_to_sub    ``+`` becomes ``-``
const_step    a constant is raised or lowered by 1 (0 always becomes 1)
index_step    a constant bit index is raised or lowered by 1
shift_step    a constant shift amount is raised or lowered by 1
cond_invert   the condition ``c`` of an ``if`` becomes ``!(c)``
stuck_0       the right-hand side of a one-line assignment becomes ``'0``
stuck_1       the right-hand side of a one-line assignment becomes ``'1``
============= ===================================================================

A stuck fault always differs from the old value. A line that assigns a
constant 0 is stuck at ``'1`` and a line that assigns 1 or all ones is stuck
at ``'0``.

2.4 Draw
--------

The candidates of each class are shuffled by ``shuf`` with the random source
``yes 4711``. Lines are taken in that order until 15 of the class are held,
with at most two lines per file and four per unit. The ids run from ``m01`` in
the order the rows were drawn.

``make mutants-draw`` writes the table when it does not exist. When it exists,
the table is never rewritten and only the shortfall of each class is drawn
and appended under new ids. A row leaves the table only when its mutant does
not build or its line is gone from the RTL, and the next draw replaces it with
a line of the same class. ``draw.py --prune`` moves a row whose unchanged
text now stands on exactly one other line of its file, removes a row whose
text is gone, and appends in the same call a replacement of the same unit and
class drawn from another line.

The coarse estimator, the fine estimator (with ``vtnr_sad_array``) and the
composer, and later the statistics unit, joined after the 30 lines were
drawn. ``draw.py --units coarse,fine,composer`` (and ``--units stats``) draws one control and one data line for each of them
from its own files, with the same shuffle, and appends them under new ids, so
each of these units has a share of two rows. A unit that loses a row is
topped up by the same call.

Rows for changed RTL are drawn from named files with ``--files``, with the
same shuffle and the file cap counted among the rows of that call.
``--lines FIRST:LAST`` keeps the lines in that range, ``--classes`` names the
classes drawn (both by default), ``--count`` the rows of each class and
``--test`` the test that the rows take. The table below gives the draws that
added the rows ``m50`` to ``m59`` for the sub-sample offset of the coarse
estimator, the spatial filter, the emitter's start behind the write-back and
the input stage's latency limit. The spatial filter is a unit of its own
(``vtnr_spatial*``) and is enabled in ``dv/mutants/enabled.txt``.

========= ============================================================ =========================
Rows      Files and options                                            Test
========= ============================================================ =========================
m50, m51  ``vtnr_coarse_surface.sv``                                   ``coarse_surface_r16_b8_p80``
m52 - m55 ``vtnr_spatial.sv``, ``_ctrl``, ``_shape``, ``_window``,     ``spatial_random_s1``
          ``_store``, ``--count 2``
m56, m57  ``vtnr_emitter.sv``, ``--lines 173:253`` (read requests)     ``top_random_s11``
m58       ``vtnr_input.sv``, ``--lines 232:232 --classes control``     ``input_inflight_b8``
m59       ``vtnr_input.sv``, ``--lines 516:528 --classes data``        ``top_slow_write``
m60, m61  ``--prune``, replacing m35 and m44, whose lines left           ``coarse_random_s1``
          ``vtnr_coarse.sv``
m62, m63  ``vtnr_coarse_select.sv`` (prediction, penalty, row store)   ``coarse_narrow_b16_s29``
m64, m65  ``vtnr_coarse_search.sv`` (8 x 4 support, zero-mean SAD)     ``coarse_level_k3_b16_s46``
m66, m67  ``vtnr_fine_load.sv``, ``--lines 429:500`` (level offset)    ``fine_level_s21``
m68, m69  ``vtnr_composer_load.sv``, ``--lines 335:400`` (offsets)     ``composer_level8_s31``,
                                                                       ``composer_level_k1``
m70, m71  ``vtnr_seq.sv``, ``--lines 253:520`` (steered sequence)      ``seq_angles_random_s51``
m72, m73  ``vtnr_median.sv``, ``--lines 116:328`` (mean path)          ``median_mixed_s47``
m74, m75  ``vtnr_regs.sv``, ``--lines 264:268`` (APB outputs)          ``top_apb_reset_phases``
m76, m77  ``vtnr_regs.sv``, ``--lines 250:254`` (APB error flag)       ``top_apb_reset_phases``
========= ============================================================ =========================

3 Table
=======

The table ``dv/mutants/mutants.tsv`` is tab separated with the columns below.
Its header comment repeats that every row is a deliberate test bug.

========= ===================================================================
Column    Content
========= ===================================================================
id        Mutant id
unit      Unit of the file
file      RTL file, relative to the repository root
line      Line number in the RTL at the draw
class     ``control`` or ``data``
operator  Fault operator of section 2.3
old       The line as drawn, without indentation
new       The line with the fault, without indentation
test      Test that must catch the mutant
========= ===================================================================

The draw gives every row the test of its unit, as shown in the table below.

================================= ===========================================
Unit                              Test
================================= ===========================================
dma                               ``dma_random_s1`` (``dv/tests/units.list``)
median                            ``median_seed2`` (``dv/tests/model.list``)
cache                             ``cache_random_b8_s1`` (``dv/tests/units.list``)
seq                               ``seq_random_s31`` (``dv/tests/seq.list``)
regs                              ``top_registers`` (``dv/tests/top.list``)
stats                             ``stats_s1`` (``dv/tests/stats.list``)
coarse                            ``coarse_random_s1`` (``dv/tests/coarse.list``)
fine                              ``fine_random_s1`` (``dv/tests/fine.list``)
composer                          ``composer_basic8`` (``dv/tests/composer.list``)
every other unit                  ``top_random_s11`` (``dv/tests/top.list``)
================================= ===========================================

A row whose mutant survives the test of its unit is given the test of the
case that its line serves, and the run always takes the test column. Three
rows hold such a test: m22 (scene-cut decision recorded) runs
``seq_scene_cut``, m25 (SAD index at the warp) runs ``top_scene_cut`` and m37
(last row of a 16x16 block) runs ``fine_budget_b16``.

4 Running
=========

``make mutants`` runs ``dv/mutants/run.py`` on every row whose unit is listed
in ``dv/mutants/enabled.txt``. Every testbench named by a row is first built
once on the unchanged design, the one with the most rows with every job and
the others beside it with one, and the test of each row is run there. A test
that fails there makes its rows fail as ``baseline failed``, so a broken test
is never counted as kills. For each mutant ``rtl/`` is copied to
``build/mutants/<id>/rtl`` beside links to the other folders of the
repository, so the file lists are read unchanged. The old text is checked on
its line, the line is replaced, and the testbench is built by Verilator with
the flags of ``dv/scripts/run_tests.py``. Every build, the baseline included,
compiles the simulator's C++ without optimization (``OPT_FAST=-O0``), which
makes a build about three times faster and a run three to four times slower.
The mutants run in parallel, one per core, and those of the slowest testbench
are started first. A run is stopped after ten times the baseline time, and
never less than 600 s, which leaves a mutant that hangs time to reach the
testbench's cycle watchdog in the unoptimized build.

Every build writes one object file per generated C++ file
(``--output-groups 0``) through the compiler cache ``ccache``, which is kept
in ``build/ccache``. A mutant build then compiles only the files whose text
the fault changed, and the baseline fills the cache. A fault that changes the
model's class layout (a signal that is optimized away, for example) changes
the header included by every file, so such a mutant is compiled in full.
``make mutants MUTANTS_CACHE=`` builds without the cache.

Every mutant ends with one of the verdicts in the table below.

=============== ================================================================
Verdict         Meaning
=============== ================================================================
killed          The test failed by a check (a line holding ``TEST FAILED``),
                an assertion, its cycle watchdog or another run-time
                ``%Fatal`` or ``%Error`` of the simulator
survived        The test printed ``TEST PASSED``
not built       The mutated design does not build
gone            The line no longer reads as the old text
timeout         No verdict within the wall-clock limit
crashed         The run ended without a pass or a failure message
no test         The row's test is in no list in ``dv/tests/``
baseline failed The test fails on the unchanged design
=============== ================================================================

The run prints one line per mutant and ends with ``N killed, N survived, N
not built``. It exits non-zero unless every run mutant is killed or is a
survivor waived in ``dv/mutants/waived.txt``. A waiver is a line ``<id>
<reason>``, and more than two waivers are refused. A timeout, a crash or a row
that does not build is never a kill, and it fails the run. Per-mutant logs
and ``results.tsv`` are written to ``build/mutants/``.

A unit joins ``enabled.txt`` once its own tests pass in CI.

A row holds the line number of its drawn line. ``draw.py --prune`` moves a
row whose unchanged text now stands on exactly one other line of its file, so
an edit above a drawn line does not remove the row. A row whose text is gone
is removed and replaced by ``draw.py --prune``, and a row whose mutant does
not build by ``run.py --prune``.

5 Results
=========

In the ``make mutants`` run of this build all 64 rows were run. 62 were
killed, and m49 and m52 survived as waived. The rows ``m74`` to ``m77`` over
the APB error flag and output lines are killed by ``top_apb_reset_phases``,
three of them by the assertions of ``vtnr_regs``.

The rows ``m60`` to ``m73`` of the coarse prediction and of compounding
were run on their own with ``run.py --only`` on this RTL, and all 14 were
killed, six by the assertions of the changed modules. m69 (the composer's
offset forced to all ones outside compounding) survived
``composer_level8_s31``, which runs with compounding only, and is killed by
``composer_level_k1`` (assertion ``a_offset_k1``), which its row now names.
The rows ``m50`` to ``m59`` were run on their own with ``run.py --only`` on
release 1.1's RTL. Eight were killed, most by the assertions of the changed modules.
m52 survived and is waived as equivalent: it sets the reset value of the
spatial filter's ``wr_row_r``, which is read only while ``wr_busy_r`` is set,
and the start of frame that sets ``wr_busy_r`` loads it with zero. m59 (the
input's line-ring check held true) survived ``input_inflight_b8`` and
``top_aw_hold``, where the in-flight limit binds first, and is killed by
``top_slow_write`` (assertion ``a_ring_limit``), which its row now names.
The rows ``m02`` to ``m49`` were also run on this RTL with ``run.py
--only``: every row but two was killed. m49 survived as waived, and m35 (the
coarse band's busy branch inverted) now passed ``coarse_random_s1``, whose
stimulus changed with the sub-sample centre. It hangs the band under
``coarse_random_s2``, where the bench's cycle watchdog kills it, and under
``top_random_s11``, so its row now names ``coarse_random_s2``. The
paragraphs below give the last full run, on release 1.0.


The table below gives the verdicts of ``make mutants`` in a run of
``.ci/run`` on a clean clone of this RTL, with eight jobs. Of the 38 rows, 37
were killed. m49 survived and is waived as equivalent: it ties the write data
of the write-out's line-buffer requests high, but those requests are reads,
and the line buffer's RAM takes write data only with its write enable. In an
earlier run on the same RTL, made while layout jobs loaded the machine, m35
ran out of the 60 s limit that the runner then set before its cycle watchdog
fired, which led to the 600 s floor of section 4. Before these runs the type
changes of the RTL moved m06, m14, m31, m32, m35, m37, m38, m39,
m40 and m44 to their text's new lines, and m07 (a clamp line that moved into
the package) and m28 (whose text now stands on two lines) were replaced by m48
and m49.

=== ============ ======= =========== ================== ===============
Id  Unit         Class   Operator    Test               Verdict
=== ============ ======= =========== ================== ===============
m02 input        control stuck_0     top_random_s11     killed
m04 filter       control stuck_0     top_random_s11     killed
m06 cache        control cond_invert cache_random_b8_s1 killed
m08 filter       control cond_invert top_random_s11     killed
m10 fifo         control stuck_1     top_random_s11     killed
m11 median       control index_step  median_seed2       killed
m12 median       control const_step  median_seed2       killed
m13 input        control cond_invert top_random_s11     killed
m14 cache        control stuck_0     cache_random_b8_s1 killed
m16 dma          data    stuck_0     dma_random_s1      killed
m17 fifo         data    stuck_1     top_random_s11     killed
m18 emitter      data    stuck_0     top_random_s11     killed
m19 emitter      data    stuck_0     top_random_s11     killed
m20 regs         data    stuck_1     top_registers      killed
m21 regs         data    stuck_1     top_registers      killed
m22 seq          data    stuck_0     seq_scene_cut      killed
m24 field_writer data    stuck_1     top_random_s11     killed
m25 warp         data    index_step  top_scene_cut      killed
m26 seq          data    stuck_1     seq_random_s31     killed
m27 field_writer data    stuck_1     top_random_s11     killed
m29 blend        data    const_step  top_random_s11     killed
m30 confidence   data    stuck_1     top_random_s11     killed
m31 input        control logic_swap  top_random_s11     killed
m32 input        control stuck_0     top_random_s11     killed
m33 fifo         control stuck_0     top_random_s11     killed
m34 dma          data    stuck_0     dma_random_s1      killed
m35 coarse       control cond_invert coarse_random_s1   killed
m37 fine         control const_step  fine_budget_b16    killed
m38 fine         data    stuck_0     fine_random_s1     killed
m39 composer     control stuck_1     composer_basic8    killed
m40 composer     data    stuck_1     composer_basic8    killed
m43 cache        control stuck_1     cache_random_b8_s1 killed
m44 coarse       data    logic_swap  coarse_random_s1   killed
m45 stats        control stuck_1     stats_s1           killed
m46 stats        data    stuck_1     stats_s1           killed
m47 warp         control cond_invert top_random_s11     killed
m48 cache        control stuck_0     cache_random_b8_s1 killed
m49 writeout     data    stuck_1     top_random_s11     waived
=== ============ ======= =========== ================== ===============

Rows m01, m03, m05, m07, m09, m15, m23, m28, m36, m41 and m42 left the table because
their lines were gone or their mutants did not build after design changes,
and each was replaced by a new row of the same class.

6 Known Issues
==============

* A trial mutant outside the table, which stops ``vtnr_dma_rd`` from setting
  the failed-beat flag (``failed_r[i] <= 1'b0`` in place of ``1'b1``),
  survives ``dma_random_s1``. A read burst whose error is on a beat before
  the last then goes unreported on the burst error outputs, although the
  specification (section 2.4 of ``doc/interface.rst``) marks such a burst as
  failed. The DRAM model of the DMA testbench answers every beat of a burst
  with the same response, so the case is never produced. A DMA test with an
  error response on one non-final beat, checked against the burst error
  report, would catch it.
* No mutant has been checked for equivalence by a formal tool. The waiver
  of m49 as equivalent rests on reading the write-out and the line buffer.
* Stuck faults apply to almost every assignment, so they make up 26 of the
  38 rows, and one of them (m20) changes only a reset value.
