==========================
Design Review
==========================

1 Findings
==========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases was worked later against
the plan and the requirements. Each row below gives a case that broke the
plan, its severity, the change now in the specification or the design, and
the tests or runs that cover it. The tests are named as in ``dv/tests/*.list``
and run in ``make test``. The third table gives the cases found in a release reading of
the zero-vector build and those worked through the motion chain, and the
fourth the review of the tile cache that allocates at post and the cases
found by random runs with motion and failing reads. The fifth gives the review
of the spatial filter and of the fine-search centre taken from the coarse cost
surface, and the sixth the review of the coarse prediction from the block row
above and of steered-angle compounding. The seventh gives a case of the
register port in reset.

The table below lists the findings of the first review.

== =========================================== ======== ================================== =================================
#  Failing case                                Severity Change                             Cover
== =========================================== ======== ================================== =================================
1  A slot still being written had no holder,   critical Slots are free, writing, history   ``top_slow_write`` (history 5,
   so the next start of frame could take it             or retired, a frame holds its own  eight or more frames, slow write
   and overwrite the previous frame's tail.             slot until its last write is       channel), ``seq_slow_ack``,
                                                        answered, and an assertion checks  ``seq_random_s31`` to ``s36``,
                                                        that every acknowledged write      assertion in ``vtnr_seq`` in
                                                        targets a slot still writing.      every test
2  A flush or size change at frame t+1 was     critical A frame enters the history list    ``top_size_change``,
   undone when frame t joined the list later,           when its last line is accepted,    ``top_flush``, ``seq_flush``,
   so t+1 matched against a frame of another            flush causes are applied at the    ``seq_history``, random
   size and waited for rows that never came.            next start of frame before the     configurations, geometry
                                                        references are fixed, and an       assertion in ``vtnr_seq``
                                                        assertion checks the geometry.
3  Holding frame t+1 until frame t's scene-cut critical No barrier: the confidence unit    Latency in ``top_tput_*`` (every
   decision lost about one pipeline depth per           applies the cut in block order,    line of every frame),
   frame and latency grew without bound.                and the input limits pixels held   ``seq_scene_cut``,
                                                        to a fixed bound.                  ``top_scene_cut``
4  At ranges 5, 9 and 13 the fine search       major    The fine centre is clamped into    ``fine_clamp``, ``fine_ranges``,
   centred on four times the coarse vector              the range (specification 8.2).     ``top_motion_range``
   had no candidate inside the range.
5  Video was accepted right after reset with   major    ENABLE resets to 0, no TREADY and  ``top_sof_first_cycle``,
   default settings, and a legal commit could           no memory traffic before an        ``top_commit_overlap``,
   make slots overlap at a larger size.                 accepted commit, and the commit    ``seq_commit``,
                                                        check covers overlap at the        ``fs_sof_first_cycle``
                                                        committed size.
6  With the write channel stalled, write-back  major    Write-back of a column waits for   ``top_aw_hold``, ``top_w_hold``,
   overwrote pixels before the history                  the write-out of that column, and  order assertions in
   write-out read them.                                 a line is released only when both  ``vtnr_filter`` and
                                                        emitted and written out.           ``vtnr_input``
7  The composer needed two serial DRAM round   critical Field band fetched a block row     ``composer_perf8``,
   trips per block.                                     ahead and a FIFO between the       ``composer_perf16``,
                                                        composer's front and refine stages ``composer_field_row``
8  At 8x8 with an odd block count per row, the critical The last odd block is written as   ``top_width_8mod16``,
   write-back waited for a partner block that           a half word.                       ``top_odd_sizes``
   never came.
9  Counting only sink-ready cycles scored a    major    The target is judged on the raw    ``top_tput_512x512_b16``,
   design far slower than the headline stream           frame period with the stalls on    ``top_tput_512x512_b8``,
   as passing.                                          the memory port, and the 70%       ``top_tput_2048x128_b16``,
                                                        video-stall run is reported.       ``top_tput_2048x128_b8``,
                                                                                           ``top_tput_stall_512x512_b16``
10 The read budget assumed 1.2 beats per cycle major    Capacity taken as 1.0 beat per     ``dma_read_perf`` (1.0 beat per
   where the R channel carries 1.0.                     cycle, worst case to be measured   cycle), worst case reported by
                                                        and reported.                      ``top_tput_worst_512x512_b8``
11 The fine estimator's dependent rounds and a minor    41 + 2P cycles a block with        ``fine_budget_b8``,
   serial load did not fit an 8x8 block.                double-buffered window and block   ``fine_budget_b16``
== =========================================== ======== ================================== =================================

The table below lists the cases of the second set.

== =========================================== ======== ================================== ==================================
#  Failing case                                Severity Change                             Cover
== =========================================== ======== ================================== ==================================
12 Enabled or reset while the source is in     critical While ENABLE is set and a commit   ``top_enable_midframe``,
   mid-frame, the block waited for a start of           is pending or active, beats that   ``top_malformed_mid_start``,
   frame that the source could never present.           arrive between frames without      ``top_reset_midtraffic_s40``,
                                                        TUSER are taken and dropped.       ``fs_reset_midtraffic``
13 New slot bases neither flushed history nor  major    A base change is a flush cause,    ``top_base_change``, ``seq_flush``
   protected buffers still in use.                      and its start of frame waits until
                                                        every read and write of the old
                                                        bases is answered.
14 A flushed slot could be given to a new      critical A frame holds its own slot until   ``seq_slow_ack``, ``seq_flush``,
   frame while its own frame still wrote to             its last write is answered, and    ``top_slow_write``, assertion in
   it.                                                  the slot is free only then.        ``vtnr_seq``
15 The filter path had no slack in its budget, major    Warp, median and blend run two     ``top_tput_*`` latency results,
   and a pixel count limit did not bound                pixels a clock, and the input      ``top_sink_hold``,
   latency when the pipeline ran slower.                limit is 15/8 of a block row plus  ``top_stall70``
                                                        2,048 pixels.
16 After a read error the output depended on   major    A failed tile carries its poison,  ``top_read_error_decerr``,
   DRAM timing, and a t-1 error spoiled the             exclusion starts at the first      ``top_read_error_slverr``,
   other references through v1.                         block in order whose source uses   ``top_timing_independence``,
                                                                                           ``cache_random_b8_s1``,
                                                        it, and composition without v1 is  ``cache_errors_b8_s11``,
                                                        specified.                         ``composer_lost_*`` tests
17 A write error removed a frame from the      major    A failed frame keeps its position  ``top_write_error_slverr``,
   list, so reference k no longer meant frame           in the list, so reference k always ``top_write_error_decerr``,
   t-k and composed vectors pointed at the              names frame t-k.                   ``seq_write_err``
   wrong frame.
== =========================================== ======== ================================== ==================================

The table below lists the cases found when the zero-vector build was read as
a release candidate, and the cases worked through the motion chain before its
RTL was written.

== =========================================== ======== ================================== ==================================
#  Failing case                                Severity Change                             Cover
== =========================================== ======== ================================== ==================================
18 The DMA held WVALID low until its AW        critical Write data leaves in grant order,  ``dma_clean_wmode1`` to ``3``,
   handshake, so a memory that waits for                which is the AW order, without     ``dma_wmode1_s8`` to
   WVALID before AWREADY, as AXI4 allows,               waiting for AWREADY. The DRAM      ``dma_wmode3_s10``,
   hung the block for good.                             model has three write modes.       ``dma_reset_wmode3_s11``,
                                                                                           ``top_wmode0_s71`` to
                                                                                           ``top_wmode3_s74``
19 A read error answered after its frame's     major    Frame, reference index and slot    ``dma_late_error``,
   context was released recorded stale frame            travel with every read burst, and  ``seq_read_err_late``,
   data in READ_ERR.                                    READ_ERR is written from them.     ``top_read_error_late_s75``,
                                                                                           ``top_read_error_late_s76``
20 Reads indexed by a slot or requester could  major    Every such read goes through a     ``make elab``, which now fails on
   pass the end of arrays of three or six               table padded to a power of two.    this warning
   entries, so a netlist could differ from
   the RTL.
21 A TUSER beat in mid-frame entered the input major    The specification states when such ``input_inflight_b16``,
   slice before the start-of-frame steps, and           a beat is accepted and the limit   ``input_inflight_b8``,
   the slice could pass the in-flight limit by          as L + 2, and a TUSER beat in a    ``input_enable_early_tuser_s73``,
   two beats, unlike the specification.                 dropped tail is dropped.           ``s74``, ``input_tuser_in_tail_s75``,
                                                                                           ``s76``
22 Coverage figures came from a script of the  major    Figures are read from the          ``make coverage``
   project's own, and cover points from log             simulator's coverage tool, cover
   lines.                                               points are covergroups.
23 The top level and the DMA carried no        major    Output handshake, TUSER and TLAST  Assertions in ``vtnr_top`` and
   assertions.                                          placement, outstanding limits and  ``vtnr_dma``, on in every test
                                                        channel stability at the top, and
                                                        engine crossings in the DMA.
24 Two mutant waivers rested on reasons that   minor    Both were run again with the       ``make mutants``, m25 by
   end with the estimators.                             estimators. m25 is killed, and     ``top_scene_cut``
                                                        m09 left with the old tile cache,
                                                        so no row is waived.
25 A coarse vector one decimated pixel off     major    Accuracy measured on 1,000 or more ``model_accuracy``,
   leaves the true vector outside the fine              textured blocks per block size.    ``top_motion_accuracy_b16``,
   search, so accuracy rested on 48 blocks.             Two search changes were evaluated  ``top_motion_accuracy_b8``
                                                        in the model and the remaining
                                                        misses are within one pixel. The
                                                        8x8 figure is a known issue.
26 Tiles of blocks in flight with different    major    Each tile cache splits its sets    ``top_tput_opposite_b16``,
   vectors could evict each other in the                between the estimator and warp     ``top_tput_opposite_b8``,
   tile cache, and the estimators' windows              ports and keeps 16 refills in      ``top_tput_rotation_b16``,
   evicted the warp's until the 2048x128                flight. The cache that allocates   ``top_tput_rotation_b8``,
   runs stalled.                                        at post (rows 30 and 31) later     ``top_tput_2048x128_b16``
                                                        replaced the split.
27 A search window that depended on the        critical Search windows are fixed           ``fine_poison``,
   evaluated candidates made the failure rule           rectangles per block, and the      ``top_motion_read_error_b16``,
   depend on data that may itself be failed,            decimated and field bands fail     ``top_motion_read_error_b8``,
   and a band burst failing in part left its            whole lines and rows               ``model_scenarios``
   line half valid.                                     (specification 9.2).
28 Reference 1 failed for a block left v1,     major    Failure is known before            ``model_scenarios``,
   computed from undefined data, in the                 composition, which then uses the   ``composer_field_err``,
   composition of references 2 to 4.                    left block's final vectors.        ``top_motion_read_error_b8``
29 At 8x8 the coarse support reaches into the  major    The current decimated ring holds   ``coarse_random_s1`` to ``s4``,
   block row above, which the line buffer may           16 groups placed by line sequence, ``top_thin_tall``,
   already have released.                               so the row above stays until the   ``top_odd_sizes``
                                                        coarse estimator releases it.
== =========================================== ======== ================================== ==================================

The table below lists the findings of the review of the tile cache that
allocates at post. The cache was rebuilt after the first motion build missed
throughput and latency, with posts dropped, the warp fetching its own tiles
and sets split by port. The revised plan was reviewed by a reviewer who had
only the requirements and the plan, and row 28 is replaced by row 32.

== =========================================== ======== ================================== ==================================
#  Failing case                                Severity Change                             Cover
== =========================================== ======== ================================== ==================================
30 Tags name the frame slot and are compared   critical Every cache empties the tiles of   ``top_history_drop``,
   only at post, so a valid unpinned tile of            slot s when s is allocated for     ``cache_reuse_b8_s13``,
   slot s outlived its frame: at 64x64, 16x16,          writing, and the bands key their   ``cache_reuse_b16_s14``,
   history 5, then 2 for three frames, then 5           lines and rows to their frame.     assertion in the cache that no
   again, caches 1 to 3 hit tiles six frames                                               allocated slot is pinned or
   old without an error.                                                                   pending
31 Excluding a reference when the DMA reported major    Poison travels with the tile, and  ``top_read_error_timing_b8``,
   the error made blocks one or two ahead of            exclusion starts at the first      ``top_timing_independence``,
   the failed tile keep or drop it by DRAM              block in order that reads it. The  ``cache_errors_b8_s11``,
   timing, which the model cannot follow.               report sets status only.           ``cache_errors_b16_s12``
32 With v1 missing, 4 x the coarse vector was  major    v1 is lost only when the block's   ``top_read_error_timing_b8``,
   a quarter of the motion in v1's units, so            own band lines or fine window      ``composer_*_lost`` tests,
   one tile error dropped all four references.          failed. The substitute is the      ``model_scenarios``
                                                        row's last good v1, then 16 x the
                                                        coarse vector, then zero
                                                        (specification 8.2).
33 A flush at frame t+1's start of frame could major    The slot's own frame holds it      ``top_flush_size_aw_hold``,
   free frame t's slot while its last block             until its last write is answered,  ``top_slow_write``
   row was still being written.                         as already specified.
34 After a failed slot left the list,          major    Composition counts references by   ``top_write_error_motion``
   composition by list position chained                 frame distance, and a failed frame
   vectors to the wrong frames.                         keeps its position in the list.
35 The fine search took the row and column of  minor    The row and column come from the   ``fine_*`` tests, ``make lint``
   its pick with a divide and a modulo on a             candidate grid directly.
   signal.
36 The mutant drawer and runner and the model  minor    The three scripts are rewritten in ``make mutants``, ``make test``
   check held 1,886 lines of Python.                    1,080 lines with the same output
                                                        on the same inputs.
37 A failed decimated read fails every line    major    The band reads one decimated line  ``top_motion_random_rderr_b8``,
   of its burst, and the band groups lines              per request, so a failed beat      ``top_motion_random_rderr_b16``,
   into requests by its free ring room, so              fails exactly its own line         ``top_timing_independence``
   the excluded block row depends on DRAM               (specification 9.2).
   timing.
38 The model took a held start of frame at     minor    The model takes the steps after    ``top_commit_during_hold_s85``,
   the TUSER handshake, so a COMMIT during              the cut frame is filled, before    ``top_commit_during_hold_s86``
   the hold gave it the wrong register set.             the next accepted beat.
39 The 128x64 register file's M4 supply        critical One-read one-write arrays are      ``make pnr`` (0 router
   wires end 0.024 um from its pins, and the            tiled from the 64x64 and 32x46     violations)
   router left hundreds of faults at them               register files only.
   in two layout runs.
40 BREADY and RREADY were wired to             major    BREADY, RREADY and the interrupt   ``make pnr``, ``top_reset_*``,
   ``i_rst_n``, a port-to-port path with                come from flip-flops, low from     ``dma_reset_*``, port rules of
   20% of the period that missed after the              the first edge that samples the    the top-level testbench
   clock tree.                                          reset (specification 3).
41 Write data of a granted burst could wait    minor    Every requester offers a request   ``a_w_no_data_wait``,
   on a requester that had not supplied it,             only with all its beats in its     ``a_data_whole`` and
   stalling every later burst.                          data FIFO, and assertions check    ``a_data_owed`` in every
                                                        it in the requesters and the DMA.  top-level test
== =========================================== ======== ================================== ==================================

The table below lists the findings of the review of the spatial filter and
of the fine-search centre taken from the coarse cost surface.

== =========================================== ======== ================================== ==================================
#  Failing case                                Severity Change                             Cover
== =========================================== ======== ================================== ==================================
42 With the filter's two-line delay after an   critical The emitter starts each block row  ``top_tput_sp_512x512_b16``,
   emitter that waits for the whole block row,          word by word behind the            ``_b8``, ``top_tput_sp_2048x128``
   the latency at 2048x128 8x8 is about 2R +            write-back, and an assertion       ``_b16``, ``_b8`` (eight frames,
   D + 2W + p, some 1,500 cycles over the               checks that no word is read        every line), ``top_tput_sp_``
   target.                                              before its blocks are written      ``4096x64_b8`` (reported), the
                                                        back.                              filter-off ``top_tput_*`` runs
43 A latency limit at the target less one      major    The limit is counted at the output ``top_tput_sp_*`` (cycles the limit
   line, counted after the filter, engages at           port with the latency target       held TREADY low, zero at full
   full rate at 2048x128 8x8, and each stall            itself as threshold (2 x B x W +   rate), ``top_tput_sp_limit_``
   delays the row that the filter's last two            4096).                             ``2048x128_b8`` (limit engages
   lines wait for.                                                                         with lost DRAM cycles, no hang)
44 Activities and contrast reach 18 bits at    minor    Activities and contrast are 18     ``top_sp_lines_d16``,
   16-bit depth, and a 17-bit c - threshold             bits, and c - threshold saturates  ``spatial_thin16``, random
   wraps for a thin line of 10,000 on 45,000            at 4,096 before the gain multiply. settings in ``top_sp_random_*``
   at threshold 2,000, smearing it.
45 The winner is chosen by penalized cost but  minor    The offset is zero unless both     ``coarse_surface_*`` (concave,
   the parabola uses plain SADs, so a concave           neighbours lie inside the search,  flat, ties at 0.5 and 1.5, edge
   surface moved the centre toward the worse            S0 is no greater than either and   winners, penalty 0 and large,
   neighbour, and rounding at 0.5 and 1.5 was           the denominator is positive, and   ranges 4, 5, 13 and 16)
   undefined.                                           ties round toward zero.
46 At range 5 with coarse 1 and offset +2 the  minor    The coarse estimator clamps the    ``top_motion_edge_s95``, ``_s96``,
   window was posted around 6 while the fine            centre once before the post and    assertions that every fine read
   search clamped its centre to 5, so a read            the descriptor carries it.         lies inside its posted window
   fell outside the posted window.                                                         and that the window covers the
                                                                                           warp source
== =========================================== ======== ================================== ==================================

The table below lists the findings of the review of the coarse prediction
from the block row above and of steered-angle compounding. Its rows keep the
review's item numbers with the prefix R, so they do not clash with the rows above.

=== ========================================== ======== ================================== ==================================
#   Failing case                               Severity Change                             Cover
=== ========================================== ======== ================================== ==================================
R22 K = 3, angles 0, 1, 2: a late write error  major    References are the list frames     ``cmp_write_error_k3``,
    removes frame t-1 from the list, so frame           within frame distance K - 1, and   ``cmp_write_error_k5`` against the
    t+1 (angle 0) takes t and t-2 as its two            the index is checked against the   model, each checking that no
    newest list frames and averages angle 0             newest list frame's index plus its reference repeats an angle or lies
    twice, and a failure of t itself raises a           frame distance, mod K.             beyond K - 1 and that no angle
    false angle error.                                                                     error is raised
R23 K = 3, a block inside angle 0's shadow 4   major    The motion chain matches on        Shadow figure at K = 3 and 5 on
    sigma deep: the level offset dominates the          level-compensated samples when     the steered phantom (``make
    residual, the fine and refine searches              compounding, the confidence unit   test-model``), registration inside
    pick the darkest block within 2 pixels,             tests the compensated SAD, and the and outside the bands reported,
    the confidence test drops both references,          warp and the mean use raw samples. ``cmp_phantom_*`` checking that no
    and the bands trigger false scene cuts.                                                frame is a scene cut
R24 At 8x8 the left-neighbour loop of the new  minor    The budget row is 41 + Pc cycles   ``coarse_rate_b8``, ``coarse_rate_b16``
    predictor (band read, differences, adder            with Pc at most 16 at 8x8. The     and their K = 3 runs (cycles per
    tree, penalty, compare, median) takes               SADs are computed into a double-   block against 0.9 x B x B),
    about 10 stages, so a block takes about 51          buffered table ahead of the loop,  ``top_tput_512x512_b8``,
    of its 57 cycles where the budget row               which holds only the penalty add,  ``top_tput_2048x128_b8``
    showed 41.                                          compare and median.
R25 With the 8 x 4 support an 8x8 SAD sums 32  minor    The penalty is scaled by the       ``top_motion_accuracy_b16``,
    samples and a 16x16 SAD 16, so one penalty          support's sample count over 16 as  ``_b8``, ``_zoom_b16``,
    weighs twice as much at 16x16, and a value          well as by depth (specification    ``_zoom_b8`` at the reset PENALTY,
    tuned for 8x8 over-smooths 16x16.                   8.2).                              ``model_phantoms``,
                                                                                           ``make penalty-sweep``
R26 K = 5 with HISTORY_DEPTH 2 left over: the  minor    Availability follows the frame's   ``cmp_history_k5_s323``, ``_s324``
    references were marked unavailable by               reference list, whose length comes (HISTORY_DEPTH drawn from 1 to 5),
    history depth, so references 2 to 4 were            from K when compounding.           ``make test-model`` (8x8 runs at
    dropped and the mean covered two angles.                                               HISTORY_DEPTH 2)
=== ========================================== ======== ================================== ==================================

The table below lists the case of the register port in reset.

== =========================================== ======== ================================== ==================================
#  Failing case                                Severity Change                             Cover
== =========================================== ======== ================================== ==================================
47 A transfer with reset low in its setup or   major    PSLVERR is high in the access      ``top_apb_reset_phases`` (reset
   access phase completed with OKAY, so a               phase of every transfer during     first sampled low in the access
   write was acknowledged and lost.                     which reset is low in either       phase, both phases in reset, setup
                                                        phase, the first and last cycles   phase in the last reset cycle,
                                                        of reset included. A failed write  access in the first cycle after),
                                                        changes nothing and a failed read  ``fs_apb_reset_phases``
                                                        returns zero (specification 2.5
                                                        and 3).
== =========================================== ======== ================================== ==================================
