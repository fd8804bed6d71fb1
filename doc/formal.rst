==========================
Villach-TNR Formal Proofs
==========================

1 Design
========

Fourteen units are proved with SymbiYosys at small or shipped sizes: the flop
FIFO, the RAM FIFO, the DMA burst splitter, the DMA arbiter, the DMA
outstanding burst pool, the slot ring of the sequencer, the median unit, the
fine search and its loader, the front and refinement stages of the composer,
the sequencer with its slot ring, the slot bookkeeping of the tile cache, and
the line and frame sequencing of the spatial filter.
Each proof reads the unit's own RTL through the slang front end of Yosys and
places it in a property wrapper in ``dv/formal/``. The wrapper holds a
reference model written from the unit's contract, the input contracts as
assumptions, and the properties.

The proof engines take only immediate assertions or single-expression
assertions, so every property is written twice in its wrapper. The proof form
(``ifdef FORMAL``) uses immediate assertions. The simulation form uses the same
expressions as concurrent assertions and is run by the testbenches
``tb_formal_props`` and ``tb_formal_units`` of section 6. Note that the slang
front end defines ``SYNTHESIS``, so the concurrent assertions inside the RTL
files take no part in the proofs. They are run in simulation only.

``make formal`` runs every proof task and prints a table from
``build/formal/summary.txt``. It fails when a tool is missing, when a task
fails, is undecided or times out (120 s a task, 300 s for the sequencer and
600 s for the tile slots), and when a task has no result.

2 Method
========

Properties named ``f_`` are the claims of this page. Properties named ``h_``
are induction helpers that tie the reference model to the unit's registers.
Helpers are proved like any other assertion, and a failing helper fails the
task.

Order through the two FIFOs is shown with a tracked token. At any push the
proof may choose to track the entry, records its data and the number of
entries ahead of it, and counts that number down at each pop. When it reaches
the head, the popped data must equal the recorded data. Because the choice is
free, this holds for every entry, so no entry is lost, duplicated or
reordered. In the RAM FIFO the entries ahead are counted through the output
stage first, then the RAM read in flight, then the RAM words from the read
pointer on.

The splitter is checked against a model of the request in progress (next beat
address, beats left, side field). The arbiter is checked with one counter per
requester of the takes won by others while it keeps asking. The pool and the
slot ring are checked against their own counts of issued and finished bursts
and of acknowledged rows.

The median unit is checked against a rank sort, a sum and a count of the
inputs carried beside its pipeline. The sequencer is checked against a record, taken at its ports,
of the frame last allocated to each slot and of the contexts that hold
references. The tile slots are checked against a record of the window table
entries that name each slot, kept apart from the unit's own table.

The fine search and the composer refinement compute a cost for every candidate
in the shared absolute-difference array. Their proofs replace the array's
accumulator by a free value with a Yosys cut point, and the fine search proof
also frees its winner comparison. A free cost stands for every window and
block, so the range properties hold for any image content. These two proofs and
the loader proof lower the processes and make the cut before ``prep``, so the
windows and current blocks that no property reads are removed before its
checks. With the cut after ``prep`` the refinement task did not get past the
front end within 120 s once a property read the winner registers. The sequencer
proof frees the commit check results and the format and base change flags in
the same way, which covers every register set the check can pass.

Two proof kinds are used. k-induction (smtbmc) proves a property for every
reachable state when both its base case and its induction step of depth k pass.
PDR (abc pdr) proves it for every reachable state without a depth. No task is a
bounded check. Cover tasks show that the wrappers reach their interesting
states, and the depth of each cover task is given in section 3.

3 Results
=========

The table below gives each proof task, as measured by ``make formal`` on the
shared eight-core machine with two tasks at a time. Times are wall-clock
seconds of the task. The whole run took 383 s while the machine's load average
stood near 15, so the times are upper figures.

======================= ================================ ================= ====== =======
Task                    Unit and size                    Kind              Result Seconds
======================= ================================ ================= ====== =======
fifo_prove_d1           vtnr_fifo, WIDTH 4, DEPTH 1      k-induction, k 4  PASS   2
fifo_prove_d3           vtnr_fifo, WIDTH 4, DEPTH 3      k-induction, k 4  PASS   2
fifo_prove_d4           vtnr_fifo, WIDTH 4, DEPTH 4      k-induction, k 4  PASS   2
fifo_cover_d3           vtnr_fifo, DEPTH 3               cover, depth 16   PASS   1
fifo_ram_prove_d2       vtnr_fifo_ram, WIDTH 4, DEPTH 2  k-induction, k 4  PASS   3
fifo_ram_prove_d3       vtnr_fifo_ram, WIDTH 4, DEPTH 3  k-induction, k 4  PASS   3
fifo_ram_prove_d4       vtnr_fifo_ram, WIDTH 4, DEPTH 4  k-induction, k 4  PASS   4
fifo_ram_prove_d16      vtnr_fifo_ram, WIDTH 4, DEPTH 16 k-induction, k 4  PASS   4
fifo_ram_cover_d3       vtnr_fifo_ram, DEPTH 3           cover, depth 16   PASS   3
dma_split_prove         vtnr_dma_split, SIDE_W 2         k-induction, k 4  PASS   1
dma_split_cover         vtnr_dma_split, SIDE_W 2         cover, depth 20   PASS   1
dma_arb_prove_n3        vtnr_dma_arb, N 3                PDR               PASS   2
dma_arb_prove_n4        vtnr_dma_arb, N 4                PDR               PASS   2
dma_arb_prove_n6        vtnr_dma_arb, N 6 (read DMA)     PDR               PASS   2
dma_arb_cover_n6        vtnr_dma_arb, N 6                cover, depth 12   PASS   2
dma_pool_prove_small    vtnr_dma_pool, small pool        k-induction, k 4  PASS   2
dma_pool_prove_write    vtnr_dma_pool, write DMA pool    k-induction, k 4  PASS   2
dma_pool_prove_read     vtnr_dma_pool, read DMA pool     k-induction, k 4  PASS   34
dma_pool_cover_small    vtnr_dma_pool, small pool        cover, depth 12   PASS   3
seq_slots_prove         vtnr_seq_slots, 6 slots          k-induction, k 3  PASS   6
seq_slots_cover         vtnr_seq_slots, 6 slots          cover, depth 10   PASS   10
median_prove            vtnr_median                      k-induction, k 2  PASS   32
median_cover            vtnr_median                      cover, depth 10   PASS   13
fine_search_prove       vtnr_fine_search                 k-induction, k 4  PASS   19
fine_search_cover       vtnr_fine_search                 cover, depth 16   PASS   10
fine_load_prove         vtnr_fine_load                   k-induction, k 3  PASS   20
fine_load_cover         vtnr_fine_load                   cover, depth 16   PASS   19
composer_front_prove    vtnr_composer_front              k-induction, k 2  PASS   2
composer_front_cover    vtnr_composer_front              cover, depth 10   PASS   2
composer_refine_prove   vtnr_composer_refine             k-induction, k 3  PASS   20
composer_refine_cover   vtnr_composer_refine             cover, depth 16   PASS   18
seq_prove               vtnr_seq, 6 slots, 4 contexts    k-induction, k 2  PASS   104
seq_cover               vtnr_seq, 6 slots, 4 contexts    cover, depth 24   PASS   39
cache_slots_prove       vtnr_cache_slots, 8 tiles, 4     k-induction, k 1  PASS   123
                        handles
cache_slots_cover       vtnr_cache_slots, 8 tiles, 4     cover, depth 12   PASS   15
                        handles
spatial_prove           vtnr_spatial_ctrl, MAX_W 8,      k-induction, k 3  PASS   17
                        frames 5 to 8 by 4 to 6, 4
                        credits
spatial_cover           vtnr_spatial_ctrl, MAX_W 8, 4    cover, depth 34   PASS   39
                        credits
======================= ================================ ================= ====== =======

The two spatial filter rows were measured by ``make formal-spatial`` alone,
which ran both tasks side by side while other builds used the machine.
The two median rows were measured by ``make formal-median FORMAL_JOBS=1``
alone, one task after the other, with a load average near 12.

The splitter, the slot ring, the median unit, the fine search, the loader, the
composer stages and the sequencer have no size parameters of their own and are
proved at the package sizes (40-bit addresses, 4 KB pages, requests of 1 to
256 beats, 6 slots, 4 contexts, 4 references, 16-bit pixels, 8-bit vectors).
Every search range from 4 to 16 is covered by each range proof, because the
range is a free input within that interval. The tile slots are proved at 8
tile slots (4 a bank) and 4 handles. The three pools are listed below.

========== ========= ===== =============== ===============
Pool       Requester Total Reserve         Cap
========== ========= ===== =============== ===============
small      3         5     1, 0, 2         3, 2, 4
write DMA  3         16    2 each          8 each
read DMA   6         32    2 each          16 each
========== ========= ===== =============== ===============

The deliberate test bugs below were each applied to a copy of the RTL and run
through a copy of the named prove task outside the Makefile. The copies are
not kept. Except for the loader, every bug failed the induction step, which
fails the task without a trace from reset. Run as a bounded check of depth 34,
the first two spatial filter bugs also fail from reset, on ``f_no_overtake`` at
step 22 and on ``f_complete_bound`` at step 33.

============================================== =============== =================
Deliberate test bug                            Task            Failed property
============================================== =============== =================
RAM FIFO output entries 1 and 2 swapped        fifo_ram, d3    f_token_order
RAM FIFO read issued into a full output stage  fifo_ram, d3    h_staged
RAM FIFO output entry written as all ones      fifo_ram, d3    h_token_out
fine search offset one column off              fine_search     f_offset_in_window
fine search winner kept over a first result    fine_search     h_best_own
fine search second-round step of 3             fine_search     f_cand_in_range
loader ``o_done`` without the line count       fine_load       f_done_settled,
                                                               step 2 from reset
refinement final state without the drain       composer_refine h_drained
refinement winner flags of reference 0 only    composer_refine h_best_range
spatial completion held while a pixel is       spatial_prove   h_ending_state
offered
spatial owed pixels served only in             spatial_prove   h_ending_state
``CONS_INPUT``
spatial credit limit one above the queue depth spatial_prove   f_credit_bound
============================================== =============== =================

4 Properties
============

4.1 FIFO
--------

The FIFO properties are listed below.

================ ==============================================================
Property         Claim
================ ==============================================================
f_count_model    ``o_count`` equals pushes minus pops since reset
f_no_overflow    ``o_count`` never exceeds DEPTH
f_valid_count    ``o_valid`` is asserted exactly when ``o_count`` is above 0
f_ready_room     ``o_ready`` is asserted exactly when ``o_count`` is below DEPTH
f_token_held     a tracked entry is still stored (entries ahead below count)
f_token_order    a tracked entry leaves at its position with its own data
f_head_stable    a stalled head keeps ``o_valid`` and ``o_data``
================ ==============================================================

The helpers bound both pointers to DEPTH, tie their distance to the count and
hold the tracked data in its storage slot. ``f_valid_count`` and
``f_ready_room`` are removed by Yosys as true by construction before the
solver runs.

4.2 RAM FIFO
------------

The RAM FIFO holds up to DEPTH words in its RAM, one word in the read in
flight and three in its output stage, so its capacity is DEPTH + 3. Its
properties are listed below.

================ ==============================================================
Property         Claim
================ ==============================================================
f_count_model    ``o_count`` equals pushes minus pops since reset
f_no_overflow    ``o_count`` never exceeds DEPTH + 3
f_ready_room     ``o_ready`` is asserted whenever ``o_count`` is below DEPTH
f_valid_count    ``o_valid`` is asserted only while ``o_count`` is above 0
f_valid_soon     ``o_valid`` is low for at most two cycles in a row while
                 ``o_count`` is above 0
f_token_held     a tracked entry is still stored (entries ahead below count)
f_token_order    a tracked entry leaves at its position with its own data
f_head_stable    a stalled head keeps ``o_valid`` and ``o_data``
f_out_room       a RAM read returns only when the output stage has room, which
                 is the unit's assertion ``a_out_room``
================ ==============================================================

The helpers bound the RAM and output stage pointers, tie their distances to
the RAM count and the output count, and hold the tracked data in the output
entry, the RAM read data or the RAM word at its position. The slang front end
defines ``SYNTHESIS``, so the RAM wrapper is read in its flop form, which it
uses for arrays of up to 4,096 bits.

4.3 Burst splitter
------------------

The splitter properties hold for every cycle in which a burst is offered, not
only when it is taken. They are listed below.

================ ==============================================================
Property         Claim
================ ==============================================================
f_busy_model     ``o_valid`` is asserted exactly while a request is in progress
f_idle_ready     an idle splitter accepts a request
f_burst_range    every burst has 1 to 16 beats
f_burst_page     no burst crosses a 4 KB boundary
f_burst_order    the burst starts at the next beat of its request, holds no
                 more beats than are left, carries the request's side field,
                 and ``o_last`` is set exactly on the burst that completes it
f_burst_full     every burst but the last is 16 beats or ends at a page end
f_burst_held     an offered burst does not change until it is taken
================ ==============================================================

Together these show that the bursts of one request cover it exactly and in
order, because the model advances by the beats of each taken burst and the
last burst leaves no beat.

4.4 Arbiter
-----------

The arbiter properties are listed below. A take is a cycle with ``i_take``
and ``o_valid`` both asserted.

================ ==============================================================
Property         Claim
================ ==============================================================
f_valid_any      ``o_valid`` is asserted exactly when some requester asks
f_grant_single   ``o_grant`` is one-hot when valid and zero otherwise
f_grant_asked    no grant goes to a requester that does not ask
f_grant_named    ``o_grant_id`` names the granted requester
f_wait_bound     a requester that keeps asking loses at most N - 1 takes
================ ==============================================================

A requester that keeps asking is therefore granted by the N-th take, which is
within N cycles when every cycle takes. The bound is tight, because the cover
task reaches N - 1 lost takes at N = 6 and the proof at N = 4 fails when the
bound is lowered to N - 2.

4.5 Outstanding burst pool
--------------------------

The pool properties are listed below.

================ ==============================================================
Property         Claim
================ ==============================================================
f_count_match    every ``o_count`` equals its issues minus completions, so no
                 count wraps or goes below zero
f_within_cap     every count stays at or below its cap
f_within_pool    the sum of the counts stays at or below the pool size
f_allow_rule     ``o_allow`` is asserted exactly when the count is below its
                 cap and either below its reserve or a shared entry is free
================ ==============================================================

The helpers tie the shared count to the sum of the counts above their
reserves and bound it by the shared part of the pool.

4.6 Slot ring
-------------

The slot ring properties are listed below. A slot is open for writing from its
allocation until all three writers (strips, decimated lines, field entries)
have acknowledged their last row of every block row.

================ ==============================================================
Property         Claim
================ ==============================================================
f_free_exclusive a free slot is not open for writing, not held by a reference,
                 has no read burst in flight and is not writing
f_write_held     ``o_writing`` stays asserted while the slot is open
f_write_released ``o_writing`` falls one cycle after the last row
                 acknowledgement is counted
f_reads_idle     ``o_reads_idle`` is asserted exactly when no read is in flight
================ ==============================================================

Because a slot is only allocated while it is free, no slot is allocated for
writing while it is held. The abstraction is the unit itself with every input
free within its contract. It leaves out how the sequencer computes
``i_ref_held`` and which free slot it picks, that the sequencer allocates only
free slots (assumed, as the unit's own assertion ``a_alloc_free`` states), and
that the DMA reports issues before their completions. The commit error fields,
the frame numbers and the write error record are not checked.

4.7 Median unit
---------------

The median properties are listed below. The candidates of a pixel are the
current pixel and the valid references, and each pixel carries its own mode
(``i_mean``), so pixels of both modes can be in the stages at once.

================== ============================================================
Property           Claim
================== ============================================================
f_median_value     in median mode every ``o_median`` is the middle candidate of
                   an odd count, or the mean of the two middle candidates
                   rounded half up for an even count, with the current pixel
                   always counted
f_median_valid     ``o_valid`` follows ``i_valid`` through the advancing stages
f_current_alone    in median mode with no valid reference the output is the
                   current pixel
f_output_hold      ``o_valid`` and ``o_median`` hold while ``i_advance`` is low
f_mean_numer       the numerator after the selection stage is 2S + n, the sum
                   S and count n of the counted candidates
f_mean_divide      the divisor after the selection stage is n, one-hot
f_product_mode     each pixel's mode reaches the product stage with it
================== ============================================================

The helpers tie each insert stage to the sorted prefix, the running sum and
the mode of its inputs, and the selection stage to the two middle values. The
wrapper forms its median at the selection stage and carries it beside the last
two stages, so the induction step compares like terms and sorts no second
time. The proof holds for every pattern of ``i_advance``. With ``i_mean`` low,
which the filter gives for every frame with K = 1, the claims are those of
release 1.1 with one more stage of latency.

The product stage, the two partial products of the numerator with the halves
of the reciprocal of the one-hot n and their sum shifted by 22, is not
proved. The unit's own assertion ``a_divide_products`` compares both products
with the reciprocal table on every mean pixel in simulation. With helpers
that tie the partial products to the numerator, the induction step took 315 s
for all counts together, and had not finished after four minutes with the
count fixed at 3, both on a loaded machine, so the task would not fit the
limit. The stage is checked in two other ways. ``make test-model`` runs
``dv/scripts/check_mean_table.py``, which reads the table from
``vtnr_median.sv`` and forms the product in the same two halves for every S
from 0 to 5 x 65,535 and every n from 1 to 5 (1,638,380 cases), and fails
unless it equals ``floor((2S + n) / 2n)``. In simulation the wrapper's
assertions compare every mean with the quotient by division and with the
smallest and largest candidate (``a_mean_value``, ``a_mean_range``), and the
unit's own assertion ``a_mean_range`` checks the range in every simulation of
a frame with K of 2 or more.

4.8 Fine search
---------------

The fine search properties are listed below.

================== ============================================================
Property           Claim
================== ============================================================
f_cand_in_range    every candidate in the candidate register lies within plus
                   or minus 4R quarter pixels on both axes, for the range R of
                   the newest block
f_result_in_range  every winner given with ``o_result_valid`` lies within plus
                   or minus 4R quarter pixels, R being the range of its own
                   block
f_offset_in_window the integer offset of every issued candidate from the window
                   origin (``offset_x``, ``offset_y``) lies from 0 to 5 on both
                   axes, which is the unit's assertion ``a_offset_in_window``
================== ============================================================

The helpers bound the mask of the round in hand to positions within the
range, tie the neighbour masks of the winner to the winner and the block's
range once the block's first result has returned, and order the candidates in
the array so that a round ends only behind the block's first result.

For the winner, the wrapper carries the range of each candidate beside it
through the array and records the range of the block that last wrote the
winner register. The helpers keep the slices of one candidate together, never
let the first and the last result of one block be in the array at once, and
place every candidate that follows a block's last one behind the next block's
first. For the offsets, they bound the winner to 8 quarter pixels of four
times the centre during the first round and to 10 during the second, and keep
the masks of the second and third rounds to the inner 3 by 3 positions. The
candidates of those rounds therefore stay within the window whatever the
winner choice, which is free in the proof.

4.9 Fine loader
---------------

The loader properties are listed below.

================ ==============================================================
Property         Claim
================ ==============================================================
f_centre_taken   once a block is set up, its search centre is the descriptor's
                 ``centre``, unchanged
f_read_in_window every window read lies inside the window posted around the
                 centre, B + 6 pixels a side from three pixels left of and
                 above the displaced block (the first 14 pixels of a read at
                 8x8)
f_first_mask     a cycle later, the first-round mask is the grid of full-pixel
                 offsets whose position lies within plus or minus R
f_done_settled   ``o_done`` is asserted only once the block is set up and its
                 first mask has settled
================ ==============================================================

Because the fine estimator starts a search only when it takes a loaded block,
``f_done_settled`` gives the search the centre and mask of the two properties
above. The helpers count the lines in the deviation pipeline against the line
responses and the line requests, tie every sent line request to a settled
setup, and tie the window read held on the port to the read counters and the
window origin.

4.10 Composer front
-------------------

The front property is listed below.

================ ==============================================================
Property         Claim
================ ==============================================================
f_pred_in_range  every predictor offered with an item lies within plus or
                 minus 4R quarter pixels, R being the range of the item's
                 context
================ ==============================================================

4.11 Composer refinement
------------------------

The refinement properties are listed below.

================ ==============================================================
Property         Claim
================ ==============================================================
f_issue_in_range every candidate issued to the array lies within plus or minus
                 4R of the slot's range
f_cost_in_range  every candidate whose cost is compared lies within the same
                 bounds
f_winner_whole   every block written without bypass has a winner for each of
                 its references, which is the unit's assertion
                 ``a_winner_present``
f_best_in_range  each of those winners lies within plus or minus 4R of the
                 slot's range, which is the unit's assertion ``a_best_range``
================ ==============================================================

The helpers follow the slices of each candidate through the array and tie the
count of candidates in flight to the issue and return counters, so no result
of a block is compared after its slot is freed.

The centre candidate of each reference is its predictor, which lies within
the range, so it is always issued. The helpers record the references whose
centre has been issued, keep a last slice or a cost of each such reference in
flight until its winner is set, and keep every winner within the range while
the slot is held. A slot in the final state is still held, so its settings
have not changed since the winners were found.

4.12 Sequencer allocation
-------------------------

The sequencer properties are listed below. A context holds its references from
its grant until ``i_frame_filtered`` names it.

==================== ==========================================================
Property             Claim
==================== ==========================================================
f_ref_frame          every reference k of a holding context names a slot whose
                     last allocation was frame t-1-k
f_ref_not_own        no holding context references its own slot
f_alloc_unreferenced no slot is allocated while a holding context references it
f_alloc_unowned      no slot is allocated while another valid context owns it
f_alloc_free         the slot ring is asked to allocate only free slots
f_sequence           with K of 2 or more, a grant has fewer than K references,
                     and the index of the list frame at distance k + 1 plus
                     k + 1 equals the new frame's index, mod K
f_steer_distinct     with K of 2 or more, no two references of a grant share a
                     steering index
f_single_angle       with K = 1, a grant takes the references of HISTORY alone
                     and never drops the frame for its index
f_angle_event        ANGLE_ERR is raised only with K of 2 or more
==================== ==========================================================

``f_alloc_free`` discharges the assumption of the slot ring proof that only
free slots are allocated, so the slot ring properties of section 4.6 now hold
for the sequencer's own choice of slot. Because a slot is written only after
its allocation, no buffer is written while a reference to it is held. The
helpers give each valid context an age of 1 to 4 frames, place every frame in
slot (frame number mod 6) counted from reset, keep the history list to
consecutive frames, and bound the age of a held reference to 6 frames.

4.13 Tile slots
---------------

The tile slot properties are listed below. A table entry names a slot from the
walker's decision until the release unpins it.

================ ==============================================================
Property         Claim
================ ==============================================================
f_pin_count      each slot's pin count equals the number of live handles whose
                 entries name it, an unpin in flight included
f_pin_once       no two live entries of one handle name the same slot
f_pinned_tag     the tag of a slot that was pinned in the previous cycle has
                 not changed
================ ==============================================================

Together, ``f_pin_count`` and ``f_pin_once`` give the pin count as the number
of live table entries that name the slot. The wrapper counts by handle, which
keeps the sum to four terms.

The proof is unbounded, by k-induction at k = 1. The helpers place the named
entries of each handle between its release point and its walker point in
raster order, keep the tags of occupied slots unique within a bank, hold the
walker stages on consecutive entries of their handle's window and frame slot,
and tie the ring pointers, the walked flags and the release walk to the
handle counts at the ports. The slot matched by the decide stage must also be
in use. The slot, window and index arrays are mapped to flops before the
proof (``memory_map``), because with them as solver arrays the induction step
did not finish within ten minutes.

The base case covers the first cycle after reset only, so an error deeper in
the state space fails the induction step and leaves the task undecided rather
than giving a trace from reset. As a deliberate test bug, a copy of the RTL
that takes two off a pin count at each unpin was run through a copy of the
prove task outside the Makefile, and the induction step failed on
``f_pin_count`` in 18 s. The copy is not kept.

4.14 Spatial filter sequencing
------------------------------

The proof places ``vtnr_spatial_ctrl`` at MAX_W = 8 with 4-bit sizes in a
wrapper that models the input stream in raster order, the frames the filter
takes, the store contents as line numbers (modulo 16) per lane and word, the
column steps of the consumer, the window as column numbers and the order of
the outputs. Frames are 5 to 8 pixels wide and 4 to 6 lines high. ENABLE,
the context tag and output TREADY are free inputs, so frames of equal and of
different width and ENABLE follow each other in any mix. The take of a
filtered pixel at the port is free as well, within the outputs issued and not
yet taken. The credit limit is set to 4 instead of 16, so that a full count
and the stall it causes are reached within the cover depth. The properties
are listed below.

================== ============================================================
Property           Claim
================== ============================================================
f_column_rows      every column step takes, from the word held at the store
                   output, the line of each row its vertical clamp uses, at
                   the word and column of its position
f_push_position    a step with a taken pixel is that pixel's own column two
                   lines below the output row, and a step without one lies in
                   the last two output lines of its frame
f_window_columns   after the horizontal clamp, the five window columns of
                   every output are the clamped columns of its own row
f_out_order        outputs leave in raster order with their frame's context,
                   start of frame, end of line and end of frame flags
f_write_column     every taken pixel is written to the word and column of its
                   position, and a word is written with its fourth column or
                   the line's last pixel
f_no_overtake      a pixel of lines 0 and 1 taken while the frame before is
                   completed lies in an earlier line than the completion, or
                   in the same line at or behind the column it steps in that
                   cycle, which is the unit's assertion ``a_no_overtake``
f_complete_bound   the last output of a frame is issued by the (2W + 2)-th
                   cycle of advance after its last pixel is taken, whatever
                   the next frame does, which is the unit's assertion
                   ``a_complete_bound``
f_credit_bound     the outputs issued and not yet taken at the port never
                   exceed the credit limit, so the output queue never fills
f_credit_stall     without advance no filtered pixel is taken
================== ============================================================

Together, ``f_column_rows``, ``f_write_column`` and ``f_window_columns`` show
that every output is formed from the samples of its own clamped window, so no
stored sample is overwritten before its last read. ``f_push_known``,
``f_out_known``, ``f_push_advance``, ``f_out_advance``, ``f_real_push`` and
``f_one_ending`` keep the models in step with the unit. Advance is the
controller's own credit test, so the sequencing properties hold for every
pattern of output TREADY.

The proof is unbounded, by k-induction at k = 3. The helpers tie the unit's
writer to the stream position, the frame count to the frames whose outputs
are still to be issued, the consumer state and position to the consumer
model (``CONS_INPUT`` on the frame being taken at its own column or waiting
at column 0 of line 2, ``CONS_COMPLETE`` with the next frame's lines 0 and 1
at or behind it, ``CONS_WAIT`` before the next frame's first word of line 1),
the owed pixels to the output order, the window to the last five steps, every
store word to the line last written to it, the word held at the store output
to the rows of the consumer line, the completion count to the consumer's
progress through the last two lines, the read address register to the
consumer's column, and the credit count to the outputs not yet taken.

The cover task shows that the assumptions leave the interesting states
reachable. The steps at which it reaches them are listed below.

================ ====== =========================================================
Cover            Step   State
================ ====== =========================================================
c_ahead_tail     18     An owed pixel served from a window with two columns
                        still to be pushed
c_overlap        27     A pixel of the next frame's line 1 taken during the
                        completion
c_frame_end      33     The last output of a frame issued
c_tail_on_next   33     That output served by a step of the next frame
c_credit_stall   18     A pixel of a filtered frame held for want of a credit
================ ====== =========================================================

5 Input contracts
=================

The assumptions of each proof are the contracts on the unit's inputs. They
are listed below. In the simulation forms they are concurrent assertions named
``m_`` that check the testbench.

============== ================================================================
Unit           Assumption
============== ================================================================
every unit     reset is asserted in the first cycle
vtnr_dma_split a request is 32-byte aligned and holds 1 to 256 beats, and
               ``i_take`` is asserted only while a burst is offered
vtnr_dma_pool  an issue goes only to an allowed requester, and a completion
               only to a requester with a burst outstanding
vtnr_seq_slots an allocation names a free slot, an acknowledgement names an
               open slot and follows row order for its writer, a read issue
               stays within 33 bursts a slot, and a read completion names a
               slot with a burst in flight or one issued in the same cycle
fine search    a block starts only while the search is idle, with a range of
               4 to 16, a centre within the range and the loader's first mask
fine loader    the context of an accepted block has a range of 4 to 16, the
               block starts inside the largest frame and its centre lies
               within the range, a block is taken only when loaded, and a
               line or window response answers a request of the block in
               hand that the port has taken
composer front the context of an offered or a held block has a range of 4 to
               16, and a held block keeps the range it was taken with
composer       a ready slot keeps its settings until it is freed, and one that
refinement     is not bypassed has 1 to 3 references, a range of 4 to 16 and
               the predictors of those references within the range
sequencer      a frame ends only while open and names its own context, a
               frame is filtered and sent only after its input has ended, and
               scene cuts, filtered and sent frames name valid contexts
tile slots     a handle is taken only when the table has room, walked after
               it is taken and released after it is taken, a window spans at
               most three strips, a refill beat names a pending slot, and a
               frame slot is rewritten only when none of its tiles is pinned
               or pending and no window on it is being walked
spatial        pixels arrive in raster order with the size and ENABLE of
control        their frame, a pixel not taken stays with its fields, and a
               frame is reported sent only after its last output was issued
============== ================================================================

The FIFOs, the arbiter and the median unit have no assumption besides reset.
Reset in the first cycle is given by every testbench and is not asserted in
the RTL.

Every other contract is checked in every simulation of its unit, at unit and
top level, by the input checks listed below. They sit in the assertion
sections of the units themselves.

============== ================================================================
Unit           RTL assertions
============== ================================================================
vtnr_dma_split ``a_req_aligned``, ``a_req_beats``, ``a_take_valid``
vtnr_dma_pool  ``a_issue_id``, ``a_issue_allowed``, ``a_done_id``,
               ``a_done_counted``
vtnr_seq_slots ``a_alloc_slot``, ``a_alloc_free``, ``a_ack_writing``,
               ``a_ack_requester``, ``a_ack_row_order``, ``a_ack_row_room``,
               ``a_rd_issue_slot``, ``a_rd_count_limit``, ``a_rd_done_counted``
fine search    ``a_start_idle``, ``a_start_range``, ``a_start_centre``,
               ``a_start_mask``
fine loader    ``a_accept_range``, ``a_centre_range``, ``a_take_done``,
               ``a_lb_rsp_expected``, ``a_cache_rsp_expected``
composer front ``a_desc_range_legal``, ``a_held_range_legal``,
               ``a_range_taken``, ``a_range_kept``
composer       ``a_slot_legal``, ``a_slot_kept``, ``a_pred_kept``
refinement
sequencer      ``a_frame_end_open``, ``a_frame_end_own``, ``a_filtered_valid``,
               ``a_filtered_closed``, ``a_emitted_valid``, ``a_emitted_closed``,
               ``a_cut_valid``
tile slots     ``a_take_room``, ``a_walk_live``, ``a_release_oldest``,
               ``a_walk_strips``, ``a_beat_pending``, ``a_done_beat``,
               ``a_alloc_idle``, ``a_alloc_no_walk``, ``a_alloc_no_walk_take``
spatial        ``a_px_hold``, ``a_sof_between_frames``, ``a_pixel_in_frame``,
control        ``a_eol_position``, ``a_eof_position``, ``a_sent_counted``
============== ================================================================

The composer front proof assumes its contract in the form of these four
assertions and no more, so a range may change on a context that holds no
block. The pool, the slot ring, the sequencer and the tile slots assert their
contracts on their own registers (counts, open frame, live handles), where
the wrappers read a record taken at the ports. The two forms were matched by
reading the wrappers and the RTL, not by a proof.

6 Simulation of the properties
==============================

``tb_formal_props`` instantiates the wrappers of the first seven units (FIFO
depths 1, 3 and 4, RAM FIFO depths 2, 3 and 16, the splitter, arbiters of 3 and
6 requesters, the small and write DMA pools, and the slot ring), drives them
randomly within the contracts of section 5 for 40,000 cycles with one reset in
the middle, and counts the failures of the concurrent assertions. It also fails
when a wrapper never reaches its interesting states, for example fewer than ten
tracked FIFO tokens, a RAM FIFO that is never full or an arbiter wait shorter
than N - 1. The runs are listed below.

=================================== ============================ ===============
Test                                List                         Plusargs
=================================== ============================ ===============
formal_props_s1, _s2, _s3           ``dv/tests/formal.list``     +seed=1, 2, 3
fs_formal_props_s1                  four-state list              +seed=1
fs_formal_props_random_start_s2     four-state list              +random_start
                                                                 +seed=2
=================================== ============================ ===============

The four-state lines are kept in ``dv/formal/four_state.lines`` for the
four-state list.

``tb_formal_units`` drives the newer wrappers the same way: the median unit,
the fine search and loader, the composer front and refinement, the sequencer,
and the tile slots at 8 slots and 4 handles. Around the sequencer it models an
input stage, the pipeline's cut, filter and send events, in-order write
acknowledgements and reads of held references. Around the tile slots it models
a fill unit that answers in queue order. It fails when a wrapper never reaches
its interesting states, for example fewer than 100 even-count medians or
means, fewer than 6 changes between median and mean, no
candidate or predictor at the range edge, fewer than 100 fine search results
or refined blocks written, fewer than 10 slot reuses, no frame with four
references, or fewer than 10 slots pinned by two handles. Its runs
are listed below and are not in the four-state list.

=================================== ============================ ===============
formal_units_s1, _s2                ``dv/tests/formal.list``     +seed=1, 2
=================================== ============================ ===============

7 Known limits
==============

* The pool and slot ring proofs use bitwuzla, because with yices the
  induction step of the read DMA pool proof did not finish within five
  minutes.
* The arbiter bound counts takes. A cycle without a take does not advance the
  arbiter, so no bound in cycles holds when the consumer stalls.
* The concurrent assertions inside the RTL are not part of the proofs, as
  section 1 states.
* The median unit's product stage is checked by the exhaustive table check
  and in simulation, not proved, as section 4.7 states.
* The RAM FIFO is proved at width 4 and depths 2, 3, 4 and 16 only, with the
  RAM wrapper in its flop form. The register-file tiling and the copy that
  holds its read data, which arrays above 4,096 bits use, are not proved.
* The fine search contract holds at every start because the loader's
  properties (section 4.9) hold at every take and ``vtnr_fine`` starts a
  search only on a take, with the loader's settings and mask. This is argued
  from the connection, not proved on the two units together. The search's
  input checks of section 5 run it in simulation.
* The sequencer proof leaves the commit check results and the format and base
  change flags free, takes write acknowledgements and read bursts as free
  inputs without the slot ring's contracts, and leaves the block scheduler
  out of its cone. Its pipeline events follow the contracts of section 5.
* The tile slot proof reports an error as a failed induction step, without a
  trace from reset, as section 4.13 states. Its cover task runs 12 cycles.
* The tile slots are proved at 8 tile slots and 4 handles, where the package
  holds 128 tile slots and 32 handles a reference. The prove task was also run
  at 16 tile slots with 4 handles and at 8 tile slots with 8 handles, through
  a copy of ``cache_slots.sby`` with a 300 s limit. In both, the base case
  passed and the induction step did not finish within 300 s, so neither size
  is among the tasks. These runs shared the machine with simulator builds,
  and the prove task at 8 tile slots and 4 handles took 386 s under the same
  load (``sby`` with one job).
* The tile slot proof needs the allocation contract of section 5, not only
  ``a_alloc_idle``, which asks that no tile of the slot is pinned or pending.
  With that alone, a walker hit waiting in the decide stage on a tile of the
  slot is pinned in the same cycle as the tile is emptied, and the unit's
  assertion ``a_pinned_present`` fails in simulation. ``a_alloc_no_walk`` and
  ``a_alloc_no_walk_take`` check the rest of the contract. The sequencer
  does not allocate a slot that a holding context references (section 4.12),
  which is taken to keep every walk off such a slot.

* The spatial filter proof covers the control unit only. The line store
  arrays, the word assembly and rotation of ``vtnr_spatial_store``, the window
  register and the arithmetic are checked in simulation only. The proof is
  made at widths 5 to 8 and heights 4 to 6, and it needs frames at least 5
  pixels wide, because the first step of a frame waits for a word of its line
  1 at column 4. The specification's least width is 64.
* The spatial filter wrapper has no simulation form. The concurrent twins of
  ``f_no_overtake`` and ``f_complete_bound`` are the unit's own assertions
  ``a_no_overtake`` and ``a_complete_bound``, which run in every simulation
  of the unit.

8 Files
=======

The files of the proofs are listed below.

============================== ================================================
File                           Content
============================== ================================================
dv/formal/formal.mk            ``formal`` target and one target a proof file
dv/formal/summary.py           Result table of every proof task
dv/formal/fifo.sby             FIFO proof tasks
dv/formal/fifo_ram.sby         RAM FIFO proof tasks
dv/formal/dma_split.sby        Splitter proof tasks
dv/formal/dma_arb.sby          Arbiter proof tasks
dv/formal/dma_pool.sby         Pool proof tasks
dv/formal/seq_slots.sby        Slot ring proof tasks
dv/formal/median.sby           Median unit proof tasks
dv/formal/fine_search.sby      Fine search proof tasks
dv/formal/fine_load.sby        Fine loader proof tasks
dv/formal/composer_front.sby   Composer front proof tasks
dv/formal/composer_refine.sby  Composer refinement proof tasks
dv/formal/seq.sby              Sequencer proof tasks
dv/formal/cache_slots.sby      Tile slot proof tasks
dv/formal/spatial.sby          Spatial filter sequencing tasks
dv/formal/vtnr_*_props.sv      Property wrappers, proof and simulation forms
dv/formal/tb_formal_props.sv   Random testbench of the simulation forms
dv/formal/tb_formal_props.f    File list of that testbench
dv/formal/tb_formal_units.sv   Random testbench of the newer wrappers
dv/formal/tb_formal_units.f    File list of that testbench
dv/formal/four_state.lines     Four-state run lines
============================== ================================================
