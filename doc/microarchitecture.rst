====================================
Villach-TNR Microarchitecture
====================================

1 Design
========

The block is one pipeline on one clock. The input stage collects block row k
of the current frame in the line buffer, the block chain walks the blocks of
row k from left to right, the filter writes each finished block back over its
current pixels, and the emitter sends row k in raster order word by word
behind the write-back. The spatial filter takes the emitter's stream and
drives the video output. History frames, their decimated copies and their
vector fields are written to DRAM through the DMA and read back through the
tile cache and the two bands. Every frame carries a context, a copy of its
committed register set and its references, which every unit looks up by a
two-bit tag.

The types named below are defined in ``rtl/vtnr_pkg.sv``. Every module port
list in ``rtl/`` is the contract between units.

2 Units
=======

The table below lists the units, their modules and the state each one owns.

================== ========================= ==================================
Unit               Modules                   Owns
================== ========================= ==================================
Registers          vtnr_regs                 Live set, STATUS, IRQ_ENABLE
Frame sequencer    vtnr_seq,                 Contexts, slots, history list,
                   vtnr_seq_check,           commit counters, block scheduler
                   vtnr_seq_slots,
                   vtnr_seq_sched
AXI4 DMA           vtnr_dma,                 Read and write engines, ID table,
                   vtnr_dma_rd,              outstanding pool
                   vtnr_dma_wr,
                   vtnr_dma_split,
                   vtnr_dma_arb,
                   vtnr_dma_pool,
                   vtnr_dma_slice
Input stage        vtnr_input,               Input slice, frame-length checker,
                   vtnr_input_slice,         decimator, block sums
                   vtnr_input_dec,
                   vtnr_input_bsum
Line buffer        vtnr_linebuf              48 lines of SRAM, port arbiter
History write-out  vtnr_writeout             Strip write-out, line release
Field join         vtnr_field_join           Field items waiting for their
                                             block records
Field writer       vtnr_field_writer         Field entry write-back
Tile cache         vtnr_cache,               Four per-reference tile caches,
                   vtnr_ref_cache,           post intake, slot bookkeeping
                   vtnr_cache_post,          and window table, refill queue,
                   vtnr_cache_slots,         read ports
                   vtnr_cache_fill,
                   vtnr_cache_port
Coarse estimator   vtnr_coarse,              Current decimated ring, decimated
                   vtnr_coarse_load,         band of frame t-1, load buffer,
                   vtnr_coarse_cur,          SAD pipe, two SAD banks, row
                   vtnr_coarse_band,         store, compare tree
                   vtnr_coarse_search,
                   vtnr_coarse_select,
                   vtnr_coarse_surface,
                   vtnr_coarse_result
Fine estimator     vtnr_fine,                Current block and window buffers,
                   vtnr_fine_load,           candidate masks, one
                   vtnr_fine_search,         absolute-difference array
                   vtnr_sad_array
Composer           vtnr_composer,            Field band of frame t-1, block
                   vtnr_composer_band,       FIFO, window buffers, one
                   vtnr_composer_front,      absolute-difference array
                   vtnr_composer_load,
                   vtnr_composer_refine
Confidence         vtnr_confidence           Exclusion and scene-cut counters
Warp               vtnr_warp,                Source windows, bilinear units,
                   vtnr_warp_load,           handle releases, beat pipeline
                   vtnr_warp_interp,
                   vtnr_warp_beat
Filter             vtnr_filter, vtnr_median, Two median or mean lanes, two
                   vtnr_blend                blend lanes, write-back assembly
Emitter            vtnr_emitter              Raster read-out behind the
                                             write-back, line release
Statistics         vtnr_stats                Fill and read banks, mean divider
================== ========================= ==================================

Descriptors pass from the scheduler through the coarse estimator, the fine
estimator and the composer to the confidence unit. Each estimator ORs the
references whose search reads failed into ``desc_t.failed``, sticky within
the frame, so the confidence unit and the warp see the same availability.

3 Shared State
==============

3.1 Context table
-----------------

The sequencer exports ``o_ctx_table``, four ``ctx_t`` entries. An entry is
written at a granted start of frame, before ``o_sof_grant`` is seen by the
input stage, and stays constant until the frame's last pixel has been sent at
the video output and every write of the frame has been answered. ``geom``
holds the derived geometry of ``vtnr_pkg::geom_of``. ``steer`` is the
steering index of the frame's start-of-frame beat. ``ref_slot[k]`` is the
slot of reference index k and ``ref_avail[k]`` is set for k below
``num_refs``, so every unit takes reference availability from the frame's
reference list alone. Tags are given round robin, and a start of frame waits while the
next tag is still in use.

3.2 Commit counters
-------------------

``o_slot_commit[s]`` counts, in block rows of the frame being written to slot
s, the rows of pixels, decimated lines and field entries whose writes have all
been answered. A DMA write request carries its block row and a ``row_last``
flag on the last request of that row for its requester. Because one requester
uses one AXI ID, its acknowledgements return in request order, and the
sequencer advances a counter on each acknowledged ``row_last``. A failed write
sets ``failed`` and lowers ``fail_row`` to its row. The counters of a slot
restart at zero when a new frame is allocated to it. A reader of rows of a
slot waits until the matching counter exceeds the last block row it needs.

When ``blocks_x`` is odd, a field row can end on the lower half of a beat,
and the next row writes that beat again with its own first entry in the upper
half. The field writer sends this second write as a one-beat request that
carries the earlier row and is not ``row_last``. A failed second write
therefore lowers ``fail_row`` to the row whose last entry it overwrote, which
is the row of the beat's lower entry, as in the reference model. The
assertion ``a_req_lowest_row`` checks that every field request carries the
lowest row whose entries it writes.

3.3 Slot holds
--------------

A slot is held while its own frame is writing (from allocation until the last
write of the frame is answered), while a frame in the block references it
(from that frame's start of frame to its last filtered block), and while a
read burst to it is in flight (``o_rd_issue`` to ``o_rd_done`` of the DMA). A
slot is free when nothing holds it. Frame n uses slot n mod 6.

A read that the DMA has taken but not yet issued on AR, in a splitter or the
AR register slice, holds no slot, and neither does a request that a reader
still queues for the DMA. Such reads are safe only because every reader
finishes its requests before its frame drops the reference hold on the slot.
The assertions below check this in simulation, in the assertion section of
``vtnr_top``.

====================== =========================================================
Assertion              Rule
====================== =========================================================
a_rd_queued_not_free   No slot with beats taken by the DMA and not yet issued is
                       free in the sequencer
a_alloc_not_queued     No slot is allocated while such beats name it
a_rd_offered_not_free  No read offered to the DMA names a free slot
a_rd_issue_queued      Every issued burst was counted when its request was taken
====================== =========================================================

3.4 Live set and commit check
-----------------------------

``vtnr_regs`` holds the live set as one ``cfg_t``, the spatial filter's
ENABLE, STRENGTH, THRESHOLD and GAIN included, and writes it field by field
as the specification's register map places them. At a commit the sequencer
samples the whole set into ``vtnr_seq_check``, which checks it in five
register stages (sample, geometry, slot ends, overlaps, result). STRENGTH over
256 fails the check like WEIGHT over 256, and the set is then refused whole.
A set that passes is copied with its geometry into the frame's context, so
every unit reads the filter settings of its own frame.

Read data and the error flag of an APB transfer are registered in the setup
phase, so PRDATA and PSLVERR leave flip-flops. The error flag resets high,
and ``i_rst_n`` also forces PSLVERR high and PRDATA to zero in the access
phase, so a transfer with either phase in reset fails and writes nothing.
This gives the two outputs a path from ``i_rst_n`` that is
timed like the other paths from an input port to an output port.

3.5 Steered-angle sequence
--------------------------

The input slice keeps TUSER bits 3:1 with each beat and in its peek register,
so ``o_sof_steer`` shows the index of the start-of-frame beat that raised
``o_sof_req``, whether the beat sits in the slice or still waits at the port.
The beat is not taken before its grant, so the index stays constant for the
whole admission, which ``a_sof_steer_held`` checks in both units. The
sequencer registers the index as admission starts (``sof_steer_r``) and
writes it into the context at the grant.

Each list entry keeps its frame's index (``list_steer_r``) beside its frame
number and slot, and its frame distance (``list_distance_r``). The distance is
set to the frame count minus the frame number when the entry is pushed, moves
with the entry, and grows by one at each grant, so no subtraction of frame
numbers is timed at the flush, the cut or the grant. The terms taken from the
distances are registered one cycle ahead of their use, as the table below
shows. The list and K cannot change in the cycle before any of these uses,
because a push needs an open frame and K is committed only in the check state.

==================== ================================ =========================
Register             Value                            Used in
==================== ================================ =========================
``expected_steer_r`` Expected index of the frame,     ``S_FLUSH`` (break check)
                     from the newest entry, with K as
                     the commit leaves it
``list_recent_r``    Distance of 2 or less            ``S_CUT`` (cut length)
``list_near_r``      Distance below K                 ``S_ALLOC`` (``num_refs``)
==================== ================================ =========================

The expected index is formed from the newest entry and its distance with a
chain of compares and subtractions of K, which needs no divider. Only three
bits of the distance are used, because a non-empty list always starts with
the previous frame at that point. ``steer_high`` and ``steer_break`` empty the list in the same cycle as
the other flush causes, and ``EV_ANGLE_ERR`` is raised with the frame's
grant, so an admission cut short by a reset raises nothing. A frame refused for an index
of K or more is marked in ``no_history_r`` of its tag, and its end of frame
does not push the list. A change of ANGLES is part of ``format_change``. At K
of 2 or more, ``num_refs`` counts the list entries whose frame distance is
below K, and otherwise it is ``min(HISTORY - 1, L)`` as before.

The table below lists the assertions that cover the sequence.

========================== ====================================================
Assertion                  Rule
========================== ====================================================
a_sequence_rule            At a grant with K of 2 or more, every reference's
                           index plus its distance is the frame's index mod K
a_refs_steer_distinct      No two references of a grant share an index
a_refs_in_reach            No reference lies beyond distance K - 1
a_dropped_no_refs          A frame refused for its index has no references
a_single_angle_refs        At K = 1 the references are those of HISTORY
a_single_angle_no_error    At K = 1 no angle error is raised
a_sof_steer_held           The index is constant from admission to grant
a_list_distance            Each list entry's distance is the frame count minus
                           its frame number
a_expected_steer           In the flush state the registered index is the
                           expected index of the current list and K
a_list_recent, a_list_near The registered distance terms match the distances
                           in the cut state and at a grant
========================== ====================================================

The proof ``seq`` states the first three and the K = 1 rules as immediate
assertions (``f_sequence``, ``f_steer_distinct``, ``f_single_angle``,
``f_angle_event``), with induction helpers that tie the list's indexes to the
previous frame's K and the open frame's index to the list. Its helper
``h_terms`` ties the distances and the registered distance terms to the list.

4 Line Buffer
=============

The line buffer holds 48 lines of up to ``MAX_WIDTH`` pixels, 16 pixels a
256-bit word, in a single-port RAM. Line l, word w is at address
``l x LB_WORDS + w``. Lines are used as a ring. Every block row takes B
consecutive lines of the ring, whatever its height, so a frame of H lines
takes ``blocks_y x B`` lines. Line sequence numbers count ring lines from
reset (``LINESEQ_W`` bits, wrapping), and ``row_t.lb_line`` is the ring line of
a row's first line.

Columns beyond W-1 of the last word of a line are written by the input stage
as copies of pixel W-1. Lines beyond H-1 of the last block row are not
written, and every reader uses line H-1 in their place.

Each port presents one request at a time with valid and ready. A request is
taken when valid and ready are both high, and read data appears on
``o_rsp_data`` with ``o_rsp_valid`` of that port exactly ``LB_RD_LATENCY``
cycles later. The requester must take it then. The arbiter is round robin.

The granted request is registered before it reaches the RAM, and
``o_rsp_data`` is driven by the RAM's own read register. The read data is held
until the next read returns. Requests reach the RAM in the order of their
grants, so a read granted after a write to the same word returns the new word.

Order rules, each checked by an assertion in the unit that must keep it:

* The input stage writes ring line n only when
  ``n - min(emit_lines, wo_lines) < 48``.
* The filter writes back word w of a row only after the write-out has read
  it, which ``wo_progress_t`` tells: every word of strip index below
  ``strips_read`` of row ``rowseq``, and every word of earlier rows, has been
  read.
* The emitter reads word w of a row only after the filter has written back
  every block under it, which ``wb_progress_t`` tells: every word below
  ``words_written`` of row ``rowseq``, and every word of earlier rows, has
  been written back.
* The emitter releases the lines of a row after sending them to the spatial
  filter, the write-out releases them after reading the whole row, and each
  reports the number of ring lines released since reset.

5 Rows and Descriptors
======================

The input stage pulses ``o_row_done`` with a ``row_t`` once the last line of
a block row is in the line buffer. ``rowseq`` numbers block rows from reset.
The sequencer, the write-out and the emitter each keep a FIFO of at least four
rows, so the pulse needs no ready. The input stage streams one block sum per
block, in block order, on ``o_bsum``, and the scheduler issues one ``desc_t``
per block, in block order, with ``block_sum`` from that stream.

The input stage pulses ``o_frame_end`` when the last line of a frame has been
accepted or filled, with ``o_frame_malformed`` set when the frame broke a rule
of the specification's section 9.1. It pulses ``o_extra_lines`` once when
beats arrive after a complete frame and before the next start of frame.

The input stage also presents every beat of every decimated line on
``o_cur_dec`` (``dec_beat_t``) with ``o_cur_dec_valid``, once and in order,
one cycle after the beat enters the DRAM write FIFO. The output has no ready
and does not depend on the DMA write channel. ``group`` is bits 5:2 of the line
sequence number of the decimated line's first line, and ``row_t.dec_group`` is
the same bits of a block row's first line. A block row starts at a multiple of
B, so the decimated lines of a frame take consecutive groups, and the first
group of a frame is even. Assertions in ``vtnr_input_dec`` check the beat and
group order.

The video input passes through a two-beat register slice (vtnr_input_slice) in
the input stage. ``o_s_axis_tready`` is driven by a flip-flop and is gated only
by the reset and, between frames, by ENABLE and the commit state. TREADY is
held low behind a beat with TUSER or TLAST until the stage has consumed it, so
the stage always knows whether a frame has ended before another beat enters.
This costs one cycle of TREADY low after every TLAST beat.

Between frames a beat is taken only after it has been presented for one cycle
without TUSER. A beat that is not taken must be presented again unchanged, so
its TUSER is known from a register. A start of frame therefore stays at the
port until its grant, and beats between frames are discarded at most every
other cycle.

Within a frame the slice takes beats at full rate before their TUSER is seen,
so a TUSER beat that cuts a frame short is accepted at once, as section 5.1 of
the specification states. It stays at the head of the slice while the stage
fills the rest of the frame. The stage then returns to idle, sees the held
beat and requests a start of frame, and the sequencer takes the
start-of-frame steps at its grant, as for a beat waiting at the port. While
pixels past the width of a line are dropped (up to TLAST), every beat is taken
and discarded, TUSER beats included.

The in-flight counter adds every pixel written to the line buffer, filled ones
included, and subtracts ``i_px_sent``, which the spatial filter pulses one
cycle after each handshake at the video output. The count therefore includes
the pixels held in the spatial filter's line store. A pixel is written only
while the counter is below ``geom.inflight_limit``, which is the latency
target 2 x B x W + 4,096 of the frame being received. A full line ring or the
in-flight limit reaches TREADY only once the slice is full, which is up to
two beats later, so the specification gives the limit as L + 2 accepted
pixels. In simulation ``limit_stall`` of ``vtnr_input`` is high in every cycle
in which TREADY is low within a frame while the limit holds back pixel writes.

At full rate within the target sizes the count stays below the limit. With the
spatial filter enabled the last two lines of block row k leave the filter only
when the first lines of row k+1 arrive, so a stall of the input there would
delay them. The threshold is the target itself, counted at the port, to keep
it clear of that case.

The filter pulses ``o_row_start`` with the row's ``row_t`` once the first
line of the row's first word has been written back, and ``o_frame_filtered``
once the last block of the frame has. ``o_wb_progress`` counts the words of
the current row whose blocks are written back in full.

6 Tile Cache
============

6.1 Operation
-------------

Each reference index has its own cache (``vtnr_ref_cache``) of 128 tile
slots. A tile is one strip of 16 pixels by 8 lines of one reference frame,
refilled by one 8-beat burst. The slots sit in two single-port banks by strip
parity, 64 slots each, so a 17-pixel window line is read from both banks in
one cycle. Each slot has a tag (frame slot, strip, tile row), a state (empty,
pending or valid), a poison bit and a pin count.

A poster names a rectangle of one reference for one block (``cache_post_t``,
in pixels, each coordinate clamped into the reference frame by the cache).
The post is taken with ``o_post_ready`` and answered in the same cycle with
``o_post_handle``, an entry of the cache's window table. The cache then walks
the rectangle's tiles, one a cycle. A tile whose tag is present, valid or
pending, is pinned once more. A missing tile takes a slot of its bank that is
unpinned and not pending, chosen round robin, is retagged as pending, and its
refill is queued. A pending slot is never taken, because its burst would then
land in the new tile, and it frees itself when its burst ends. The entry
records the rectangle's first strip and first tile row and the slot of each of
its tiles, at most 3 strips by 4 tile rows. The intake holds one post while the
walker finishes the previous one, and ``o_post_ready`` is low while the window
table is full or the intake is occupied. The walker waits, and the post is
never dropped, while no slot of the bank is free or the refill queue is full.

A post is clamped and split into tiles in three cycles. The walker then takes
one tile a cycle through a registered 64-way tag compare and a decision stage,
with one idle cycle between posts, so a 12-tile post is walked 17 cycles after
it is taken. A retag is forwarded to a following compare of the same tile in
the same cycle.

A reader gives a handle and a pixel position (``cache_req_t``). The cache
clamps x and y into the frame, finds the strips of pixels x to x + 16 and the
tile row of y, takes their slots from the entry, and reads the banks. Tags are
not compared on a read. A read waits while its entry is still being walked or
one of its slots is pending, which stalls that port alone. Responses of one
port return in request order, five cycles after the request when the tiles
are valid and no other port holds the bank. The response gives 17 pixels, an ``outside``
flag per pixel and ``line_outside`` for the unclamped position, and a
``poison`` flag per pixel. Pixels that lie in a strip past the last strip of
the entry are undefined and never poisoned. A read whose line lies outside the
entry's tile rows is an error, and an assertion catches it.

Refill beats are written into the banks as they arrive and take priority over
reads, so the DMA never waits on a bank. A refill is issued only when the
slot's pixel commit counter covers the tile's block row. A refill whose burst
returned an error marks its tile poisoned. A read of a tile at or below
``fail_row`` of a failed slot is poisoned as well, read live.

The warp releases every handle of a block at the end of the block's load, in
block order, kept or not. Handles are allocated and released in the same
order, so the window table is a ring, and handles are given out from 0 after
reset in ring order. A release names the oldest live handle and unpins each
tile of its entry once. ``o_release_ready`` is low while an earlier release is
still being applied. When the sequencer allocates a slot for writing (``i_slot_alloc_valid``)
every tile that names that slot becomes empty in the next cycle. No tile of a
slot being allocated can be pinned or pending, because no frame in the block
references a free slot and no burst of it is in flight.

The table below gives the figures of each cache.

===================== ============================================
Item                  Value
===================== ============================================
Tile slots            128, 64 per bank
Window table          32 handles, ring order
Tiles per window      At most 3 strips by 4 tile rows
Pin count             0 to 32
Refills               16 queued or in flight
Read ports            Estimator (fine or composer) and warp
===================== ============================================

6.2 Ordering
------------

The table below gives the outcome where requests meet in one cache.

====================================== ========================================
Requests that meet                     Outcome
====================================== ========================================
Refill beat and read of one bank       The refill is written, the read waits
Read of a pending slot                 Waits for the refill's last beat
Reads of the two ports                 Round robin per bank cycle
Post tile and release of one slot      Both apply, the pin count is unchanged
Slot allocation and post of its tiles  Cannot happen, the slot is not
                                       referenced
====================================== ========================================

6.3 Deadlock
------------

Every block in a FIFO downstream of a poster has its handles allocated and
its refills queued, so a reader waits only for refills, which the DMA
completes on its own. A poster waits only for a free handle or an unpinned
slot, which the warp frees as it finishes earlier blocks. A window takes at
most 8 slots of a bank, well under its 64.

7 Pixel Path
============

The warp sends ``pix_beat_t`` beats of two horizontally adjacent pixels in
raster order within a block, B/2 beats per block line. ``cand_valid`` is
already low for every reference that is not kept for the block and for every
pixel whose source falls outside the frame. The filter runs two median lanes
and two blend lanes and assembles words for the write-back. At B = 8 it pairs
the two blocks of one word, and the last block of a row with an odd block
count is written as a half word with the other half zero, because that half
lies beyond the frame and the write-out has already read it.

Each median lane takes one pixel a clock and gives its result 8 cycles later,
in both modes. The filter reads each beat's mode from its frame context (mean
when ``cfg.angles`` is 2 or more) and passes it through the lane with the
pixel, so a change of K needs no drain. The stages are listed below. The
median's stages are those of release 1.1 with the output register added,
and the multiply is split over two stages, so no stage holds a whole 20 by
22 bit product.

========== ===================================== ==============================
Stage      Median                                Mean
========== ===================================== ==============================
0 to 4     Insert the current pixel, then each   Add each counted candidate to
           valid candidate, into the sorted row  the 19-bit sum S beside the
                                                 count n
5          Select the two middle values by n     Form 2S + n and register n
                                                 one-hot
6          Average the two values, rounded up    Multiply 2S + n by bits 10:0
                                                 and by bits 21:11 of the
                                                 reciprocal, each a choice of
                                                 products by constants
7          Register the median                   Add the two products (the
                                                 second shifted by 11) and
                                                 register bits 37:22
========== ===================================== ==============================

A word is counted as written back when the line-buffer write of its last
block line is granted (line B-1 of the odd block at B = 8, or of the row's
last block when the count is odd). Lines below the frame are not written but
are counted in the same place. The line buffer serves requests in grant
order, so an emitter read granted after that cycle returns the new word.

The emitter takes each row from ``o_row_start`` and reads it line by line,
one word a request, in raster order. A request waits until
``o_wb_progress`` covers its word, so line 0 follows the write-back word by
word and the later lines of the row are read at full rate. Each row leaves
about W cycles earlier than with a wait for the row's last block, and the
stream may pause within line 0 of a row. The assertion ``a_read_after_wb``
checks the order. The words pass through a four-entry queue, which keeps one
entry free for every read in flight, to a serializer that sends one
``px_t`` pixel a cycle to the spatial filter, with ``sof``, ``eol`` and
``eof`` set from the row's position in its frame.

The spatial filter (``vtnr_spatial``) drives the AXI4-Stream output. STATUS
FRAME_DONE, the release of the frame's context in the sequencer and the
in-flight counter of the input stage all take their pulses from its
``o_px_sent``, ``o_frame_sent`` and ``o_frame_sent_ctx``, which follow the
handshakes at the port by one cycle. With the frame's spatial ENABLE clear
the unit passes the stream through in the same cycle, so the port shows the
emitter's timing.

8 Block Records
===============

Whether a reference is excluded for a block by a failed read is known only
when the warp has loaded the block's source windows, after the confidence unit
has already produced the block's field item. At the end of each load the warp
therefore presents a ``block_rec_t`` on ``o_rec``, in block order. It holds
``failed``, the references excluded by a failed read, which is the sticky
per-frame flag of section 9.2 of the specification, together with the keep
flags, SAD_0 and v1 that the warp received with the descriptor.

The field join (``vtnr_field_join``) queues the field items of the confidence
unit and the failed flags of the records, and passes an item on to the field
writer with ``entry.valid`` cleared at every failed reference once both heads
are present. A record is taken only when the statistics unit takes it in the
same cycle, so the statistics unit sees every block exactly once and never
waits for the field writer's queue to drain.

The join cannot deadlock the block chain. A field item is pushed in the same
cycle as its descriptor, so the descriptor of every item waiting in the join
is already in the confidence unit's output queue, the warp's queue or the
warp's load stage, and the warp needs nothing from the field path to load it.
The record queue waits only for the field writer, which drains through the
DMA independently of the warp. The item queue holds 16 entries, more than the
13 blocks that can sit between the confidence unit and the end of a load, so
the confidence unit is not held back by blocks that the warp has yet to load.

The warp starts a load only when its record register will be free at the end
of it, so a finished load never waits for its record. The statistics unit
holds off records for about 30 cycles after the last block of a frame while
its divider runs. The last record of frame t is always taken before the warp
starts the first block of frame t+1, which places the bank swap before the
first pixel of frame t+1 is sent.

9 Statistics
============

The statistics unit counts each block two cycles after it takes the record.
A reference k is available when ``ref_avail[k]`` is set and ``failed[k]`` is
clear, and the block adds one to the exclusion count of every available
reference that is not kept. A block with reference index 0 available and
``sad_valid`` set adds one to its histogram bin and to the block count, and
adds v1 to the two vector sums.

The counters sit in flops in a fill bank and a read bank. After the frame's
last block, a restoring divider finds the magnitude of each mean from the
magnitude of its sum and the block count, one quotient bit a cycle for x and y
together, and the sign is applied afterwards. In the cycle of the last
quotient bit the fill bank is copied into the read bank and cleared, and
STATS_READY is raised one cycle later. Word 71 takes the steering index and
ANGLES from the frame's context with the frame's last block, like the frame
number. ``vtnr_top`` merges this event into the
event bits that the sequencer passes to the registers, so STATUS keeps one
owner. A window read latches its word from the
read bank in the APB setup phase and presents it in the access phase.

10 DMA
======

A read request names up to 256 beats at a 32-byte aligned address. The DMA
splits it into INCR bursts of at most 16 beats that never cross a 4 KB
boundary, and returns the beats in order on the shared data bus with
``o_rd_valid`` of the requester, ``o_rd_last`` on the last beat of the request
and ``o_rd_err`` on each beat whose response is SLVERR or DECERR. A requester
treats a whole burst as failed when any of its beats is. A requester presents a
request only when it can take every beat of it, so RREADY stays high. Write
requests split likewise, and the requester supplies data beats on its own
port in order. ``o_wr_ack`` reports each request once all of its bursts have
been answered, in request order per requester, with ``error`` set when any of
them failed and ``resp`` holding the first failed response. ``o_rd_issue``
and ``o_rd_done`` report each read burst's address issue and last beat with
its slot.

On the read side a request splitter steps to its next burst in the cycle after
its grant and takes no part in arbitration in that cycle, so one requester
issues at most one burst every two cycles. The pool count and the burst record
are taken at the grant. A splitter takes its next request in the cycle after
the grant of its last burst.

Every read burst is tracked per ID from its grant to its last beat with the
context tag, frame number and slot of its request. ``o_rd_err_info`` reports a
failed burst from that record, and the sequencer writes READ_ERR from the
report alone (frame, reference index from the requester, slot and response).
The context table is not read, because a burst can end after its frame's
context has been released and given to a later frame. The requesters fill
``dma_rd_req_t.frame`` from the context of the frame they read for.

The write arbiter grants a burst into the AW register slice and, in the same
cycle, writes its ID and length into an order FIFO of 16 entries. The W path
serves the head of that FIFO, taking the beats from the requester's data port
into the W register slice at one beat a cycle, and pops the entry on the last
beat. W order is therefore grant order, which is AW order, and write data
never waits for AWREADY. The FIFO cannot overflow, because an entry lives from
grant to last W beat, inside the pool's span from grant to response (AXI4
answers a burst only after its last W beat), and the pool allows at most 16
bursts.

Because W follows grant order, a requester that was slow to supply its data
would hold up the data of every burst granted after it. The three write
requesters avoid this, because each offers a request only once every beat of
it is in its data FIFO. The strip write-out counts a strip as ready three
cycles after its last line-buffer read, when the word of that read has entered
the FIFO, and the field writer and the decimator push a request into their
request FIFO in the cycle that pushes its last beat. Every burst that the DMA
cuts from a request therefore finds all of its beats waiting. A beat needs
three cycles from the write port of a ``vtnr_fifo_ram`` to its output, and a
request needs at least three cycles from its push into the request FIFO to the
head of the order FIFO, so the field writer and the decimator meet the rule
with no cycle to spare. A deeper output path on the data FIFO or a shorter
request path in the DMA would break it. Resets clear the requesters and the
DMA together, and flushes and error responses change neither the requests nor
their data.

The table below lists the assertions that check this rule in simulation.

==================== ===================== ==========================================
Assertion            Module                Rule
==================== ===================== ==========================================
a_data_whole         vtnr_writeout,        The data FIFO holds the beats still owed on
                     vtnr_field_writer,    taken requests plus every beat of the
                     vtnr_input_dec        offered request
a_data_owed          vtnr_writeout,        A beat is taken only while a taken request
                     vtnr_field_writer,    owes it
                     vtnr_input_dec
a_w_no_data_wait     vtnr_dma_wr           While a burst heads the order FIFO, its
                                           requester's data is valid
==================== ===================== ==========================================

The requester model of the DMA unit testbench leaves gaps in the write data on
purpose, to exercise the W path when data is late. Its tests with gaps run
with ``+wr_data_gaps``, which turns ``a_w_no_data_wait`` off.

The table below lists the checks that ``vtnr_dma`` makes across its engines in
simulation.

============================== ===================================================
Assertion                      Rule
============================== ===================================================
a_rd_req_hold, a_wr_req_hold   A request stays valid and stable until taken
a_wr_data_hold                 A write data beat stays valid and stable until taken
a_wr_data_grant                At most one requester is offered write data ready
a_ar_id, a_aw_id               A burst's ID names its requester, and the burst
                               continues that requester's oldest open request
a_rd_pool_count                The read pool holds the bursts on the AR and R
                               channels plus at most two in the AR slice
a_rd_reports                   ``o_rd_issue`` less ``o_rd_done`` follows the bursts
                               in flight on the port, one cycle later
a_rd_limit, a_wr_limit         At most 32 reads and 16 writes outstanding
a_wr_pool_count                The write pool holds the bursts addressed and not
                               answered plus at most two in the AW slice
a_wr_ack_requested             An acknowledgement has a request of its requester
a_b_after_aw                   A response has an addressed burst of its ID
a_w_length                     Every W burst has AWLEN plus one beats
============================== ===================================================

11 Coarse Estimator
===================

The coarse estimator (``vtnr_coarse``) has four parts in a row. The load
stage (``vtnr_coarse_load``) takes descriptors through a two-entry input
queue, works out the block's decimated support, its band window and its ring
groups in two register stages, and copies the support and the window from
the current ring and the band into a load buffer. The SAD pipe
(``vtnr_coarse_search``) takes the whole buffer and writes the SAD of every
candidate into one of two banks. The select stage (``vtnr_coarse_select``)
forms the block's predicted vector, adds the penalty to the 81 SADs of the
bank and picks the winner. A result stage sets ``coarse`` and ``centre``, ORs a sticky
per-context flag into ``failed[0]`` and sets ``coarse_lost`` and ``v1_lost``
when the block's own band lines failed. It posts the fine window of frame t-1
around the centre to cache 0 and holds the block until the post is taken, then writes the
returned handle into ``handle[0]``, sets ``posted[0]`` and feeds an output
queue of eight descriptors. The output queue lets the coarse
estimator run about one DRAM round trip ahead of the fine estimator.

11.1 Load
---------

The current ring (``vtnr_coarse_cur``) holds 16 decimated lines of the
current frames in a 1R1W RAM of 1,024 words, with a present bit per group set
by the line's last beat. Groups are released once the last block of a row
has loaded, and at 8x8 one row later because the next row reads them as its
row above. A descriptor without a reference still waits for its groups, so
the release order holds, and then passes with a zero vector.

The band (``vtnr_coarse_band``) holds 16 decimated lines of frame t-1 in a
1R1W RAM. It fetches whole lines in order, one request a line, once the line
has ring room and its block row is committed. No burst then holds samples of
two lines, so a failed beat fails exactly its own line whatever the DRAM
timing, and a line counts as present with its last beat. Lines are placed at running
ring positions, so a frame starts right after the previous frame's last line,
and each ring line is tagged with the context it was fetched for. The band
holds lines of up to two frames. Once the lines of one frame are requested,
it looks for the next frame in the context table (the next context, frame
number plus one) and fetches that frame's first lines as soon as ring room and
the slot's commit counter allow, so the first block of a frame does not wait
for the previous frame's reads to drain. Contexts are given round robin with
consecutive frame numbers (section 3.1), which the band relies on.

The load stage reads the block's context when it takes the descriptor, so
the context must be written before the first descriptor of its frame
arrives. The scheduler guarantees this because a row is issued only once its
lines are in the line buffer.

The support is 4 decimated lines by 4 columns at 16x16 and by 8 columns at
8x8, in both cases with every position clamped to the decimated frame. At 8x8
the columns run from three left of the block's two to three right of them,
and the lines are the block's two and the two above. The load buffer holds a
window of 12 lines by 16 columns and the support of 4 x 8 samples, of which
16x16 uses 12 x 12 and 4 x 4.

11.2 SAD pipe
-------------

The SAD pipe evaluates two candidates a cycle in raster order on 64
absolute-difference units, of which 16x16 uses 32. Its window rows shift up
as the walk moves down, so a pair reads only rows 0 to 4. Its first pair
issues two cycles after it takes a block, and it takes the next block 9
cycles after the last pair, so a block occupies it for
``ceil((2C + 1)^2 / 2) + 10`` cycles, 51 at C = 4. The table below lists its stages.

===== ===============================================================
Stage Work
===== ===============================================================
1     Reference samples of both candidates picked from the window
2     ref - cur per sample, and the reference sums of each four samples
3     Pairs of those sums, the first with N / 2 - Sc added
4     Sr - Sc + N / 2 and the level offset, an arithmetic shift by 4 or
      5 bits, or zero with one angle
5     Absolute deviation ``|ref - cur - off|`` per sample
6     Sums of four deviations
7     Sums of four of those
8     SAD of the candidate, written to its bank in the next cycle
===== ===============================================================

The current sum Sc is formed from the support in three stages after the
block is taken (sums of four samples, pairs of those, the total), which is
in time for the first pair at stage 3. With one
angle the offset is zero and every SAD is the plain SAD of release 1.1's
support. SADs are 22 bits wide, enough for 32 deviations of 17 bits.

11.3 Banks and block slots
--------------------------

Past the load buffer a block holds one of two slots, each with its own bank
of 9 x 9 SADs. The SAD pipe fills the bank of one block while the block
before it runs the select stage or waits for the result stage. The select
stage takes blocks in order, and a block enters it only once the block
before it has moved into the result stage, because the prediction needs the
left block's winner. A slot is freed two cycles after its block moves on,
once the sub-sample offset has read its bank. The banks hold 3,564 bits of
flops.

11.4 Row store and prediction
-----------------------------

The row store is a 1R1W RAM of one entry per block column (512 entries of 8
bits, the x and y components of 4 bits each). The winner of every block is
written to its column one cycle after it is decided, as zero where the
block's band lines failed. When the SAD pipe takes a block, the store reads
the entries of the block's column and of the column to its right. Every
block at least two places earlier in block order has written its entry by
then. An entry of the block just before (in a frame one or two blocks wide)
is taken from the winner register instead, which also supplies the left
vector.

In the first block row of a frame the prediction is the left vector, or zero
for the first block. In later rows it is the median of the left, above and
above-right vectors per component, with the above vector taken for the left
one in the first column and for the above-right one in the last column.

11.5 Select loop
----------------

The penalty of a block is PENALTY x 2^(D - 8) x N / 16 (17 bits), formed in
the load stage by a shift. The loop adds ``Pen x (|cx - px| + |cy - py|)`` to every
SAD of the bank at once and reduces the 81 costs in a tree of seven compare
levels. A node keeps its earlier candidate unless the later one has a lower
cost, or the same cost and a shorter vector, which gives the raster-order
tie rule. Candidates outside plus or minus C are marked invalid at the
leaves. The table below lists the stages from the start of a block to its
winner.

===== ===============================================================
Stage Work
===== ===============================================================
1     Prediction (median of three), and Pen x k for k = 0 to 8
2     One-hot distance selects per candidate column and row
3     Penalty terms per column and per row
4     Cost of each candidate, its SAD plus its column and row terms
5-11  Seven levels of the compare tree, one compare of 30 bits each
===== ===============================================================

The loop Pc is therefore 12 cycles from the start to the winner register,
and with the move into the result stage the select stage takes 14 cycles a
block. It runs beside the
SAD pipe of the next block, so the SAD pipe sets the rate.

11.6 Sub-sample offset
----------------------

When a block moves into the result stage, the offset unit
(``vtnr_coarse_surface``) reads the winner's SAD and those of its four
neighbours from the block's bank in one cycle and forms the offset of each
axis in the stages listed below, with no divide. The result stage then adds the offset to
four times the coarse vector, clamps the sum to plus or minus R, writes it to
``centre`` and, a cycle later, forms the window origin from it. The window
keeps its size of B + 6 pixels a side. The block waits in the result stage
for these eight cycles while the next block is already searched, so the rate
does not change.

The table below lists the offset stages. No stage has more than one add or
compare of up to 25 bits in its path, to meet the 320 MHz clock.

===== ===============================================================
Stage Work
===== ===============================================================
1     Winner, span C and the block's bank registered, and the rows and
      columns to read decoded into one-hot selects
2     Five SADs read through the one-hot selects, and whether both
      neighbours of each axis lie in plus or minus C
3     S- - S0 and S+ - S0 per axis
4     den as their sum, n as the magnitude of their difference, and the
      rule of the specification (neighbours inside, S0 no greater than
      either)
5     4n and 3 x den, and whether den is above zero
6     Offset 0, 1 or 2 from the compares of 4n with den and 3 x den,
      signed toward the lower neighbour, or 0 where the rule fails
===== ===============================================================

11.7 Assertions and rate
------------------------

The select stage keeps a simulation shadow of the row store and asserts that
the prediction equals the median of the shadow's entries under the edge
rules, that each entry read for a later row was written for the same column
by the row above in the same context, and that the prediction and the
winner lie in plus or minus C. The SAD pipe asserts that every candidate is
evaluated and that the level offset is zero with one angle. The offset unit
asserts that every offset lies in -2 to 2 and equals the nearest integer to
2n / den (the smaller on a tie), worked out in integers from the five SADs it
read, or zero where the rule fails, and that the read selects are one-hot and
read the winner's own SAD. The result stage asserts that the centre lies
within plus or minus R and within 2 of four times the coarse vector unless
clamped, and that the posted window starts at the centre less three.

The table below gives the steady rate at RANGE 16, printed by the
``coarse_rate_b8`` and ``coarse_rate_b16`` tests of ``make test``.

======== ============== =================
Block    Cycles a block Limit (0.9 x B^2)
======== ============== =================
8 x 8    51.0           57.6
16 x 16  51.0           230.4
======== ============== =================

12 Fine Estimator
=================

The fine estimator (``vtnr_fine``) runs a load stage, a search stage and a
drain stage, followed by an output FIFO of four descriptors. The load stage
(``vtnr_fine_load``) registers the descriptor with its context, reads the B
current lines from the line buffer (line H-1 stands in for lines below the
frame) and the (B+6) x (B+6) window of frame t-1 from cache 0, one request a
line at 8x8 and two at 16x16 (at x0 and x0 + 5), each with the block's cache
handle. The window starts three pixels left of and above the block displaced
by ``centre``, which the coarse estimator has already clamped and posted the
window around, so the loader clamps nothing. It computes DEV as the lines arrive and ORs the poison of the window
pixels only into ``failed[0]`` and ``v1_lost``. A finished load is held until
the search stage takes it, so the next block loads while the current one is
searched.

The loader also forms the block's level offset (specification section 8.9).
The central B x B samples of the window, at window lines and columns 3 to
B + 2, are summed as they arrive. One stage registers the central samples of
a read (columns 3 to 16 from the first read of a 16x16 line and columns 17
and 18 from the second), the next adds them, and an accumulator of 26 bits
takes the line sums. The accumulator starts from ``B^2 / 2 - block_sum`` in
the setup cycle, so at the end it holds ``Sw - Sb + B^2 / 2`` and the offset
is its arithmetic shift by 6 or 8. The offset is forced to zero when the
frame's ANGLES is 1. A load is done only after its last line sum has been
added, two cycles after the last window read. These cycles are hidden behind
the search of the block before it, and the cycles per block in the table
below are those of release 1.1.

The search stage (``vtnr_fine_search``) copies the window and the current
block from the loader in one cycle. One 25-bit candidate mask drives the
three rounds: round 1 is the in-range 5x5 full-pixel grid, and rounds 2 and 3
are the in-range neighbours of the previous winner at steps of 2 and 1
quarter pixels, with the winner's cost carried over. A slice is an 8x8
quadrant, so a 16x16 candidate takes four slices. The 9x9 reference samples
and the 8x8 current pixels of a slice are registered straight into the
absolute-difference array (``vtnr_sad_array``), whose cost appears
``SAD_LATENCY`` cycles after the last slice. The winner compare (cost, then
``|vx| + |vy|``, then raster order) also forms the next round's masks, so the
gap between rounds is seven cycles. A block enters the search only when the
output FIFO has room, so a winner never waits.

The search copies the offset with the window and hands it to the array with
every slice, because the next block's buffers are copied while the last
candidate of the block before it is still in the candidate register. The
array adds the offset to each current sample in its first stage, beside the
weighted reference samples, so its second stage takes the 17-bit magnitude of
an 18-bit signed difference. The adder tree is one bit wider than in release
1.1 (20-bit group sums and a 23-bit tree), and the accumulator over the
slices saturates at ``2^24 - 1``. With a zero offset every SAD is that of
release 1.1, and the limit is never reached.

Every window read lies inside the posted window, which the loader asserts
and its proof shows. The loader asserts that its offset is zero when ANGLES
is 1, lies within plus or minus 65,535, holds until the block is taken and is
complete when the load is done. The estimator asserts the ANGLES rule again
from the context table at the hand-over, and the array asserts the range of
every offset it is given. The estimator also asserts that the warp's source of v1,
from ``floor(v1 / 4)`` to ``ceil(v1 / 4) + B - 1`` pixels from the block,
lies inside the same window, because the warp reads it through the same
handle. With the centre c, v1 lies within 11 quarter pixels of 4c, so the
source lies between c - 3 and c + B + 2.

The table below gives the storage, all in flops because one candidate reads
81 reference samples in a cycle.

======================== ====================== ===========
Storage                  Size                   Bits
======================== ====================== ===========
Windows                  2 x 22 x 22 pixels     15,488
Current blocks           2 x 16 x 16 pixels     8,192
======================== ====================== ===========

The table below gives the cycles per block with an always-hitting cache,
measured by the ``fine_budget_b8`` and ``fine_budget_b16`` tests of
``make test``.

======== ============== ==================
Block    Cycles a block Limit (0.9 x B^2)
======== ============== ==================
8 x 8    49.9           57.6
16 x 16  162.6          230.4
======== ============== ==================

With every candidate of the three rounds in range the search takes 41 + 2 x 7
cycles at 8x8 (55) and 4 x 41 + 14 at 16x16 (178).

13 Composer
===========

The composer (``vtnr_composer``) finds the vectors to reference indexes 1 to
3 of each block. It is split into a front stage, a block FIFO, a loader and a
refinement engine, and it owns the field band of frame t-1. The table below
lists its modules.

============================ ================================================
Module                       Content
============================ ================================================
vtnr_composer_band           Field band reads, ring state and two entry RAMs
vtnr_composer_front          Block centre, field lookup, predictors, posts
vtnr_composer_load           Current block and window reads for one block
vtnr_composer_refine         Window buffers, candidate sequence, SAD array,
                             winners and output register
vtnr_composer                FIFO of eight blocks and the connections
============================ ================================================

13.1 Front stage
----------------

The front stage takes one descriptor at a time. When ``v1_lost`` is set it
first replaces v1 by the substitute of the specification's section 8.2, from
the last good v1 of the row, which it keeps per context, or from the
fine-search centre in quarter pixels (``4 x centre``). It computes the block centre and its field entry (ex, ey), waits until
block row ey of the band is resident, reads the entry and forms the three
predictors. It then posts the window of every present reference to its cache,
holds each post until it is taken, and pushes the block into the FIFO with the
returned handles once every post is taken. Each window covers the warp's
source of every candidate within one quarter pixel of its predictor, which
the front asserts, so the warp's reads of the final vectors stay inside it. A block takes six or seven cycles
in the front stage when the caches take its posts at once. The front stage
never waits for the result of another block.

13.2 Field band
---------------

The band holds eight block rows of frame t-1's field as ``band_entry_t``
entries. Even block columns are kept in one 1R1W RAM and odd ones in another,
so both entries of a 256-bit beat are written in the same cycle whatever the
parity of the row's first entry. One read request covers one whole block
row. Up to four requests are outstanding. Row r is requested once the slot's
field commit counter exceeds r, and only while r lies between the lowest row
that the current block row can reach and the highest row that the next block
row can reach. Each ring row is keyed by its block row and frame number, and a
frame start does not clear the ring. A small queue of the reads in flight
tells each returning beat which ring row it fills, and a new row waits only
until its own ring row has no read in flight, so the next frame's first rows
are fetched while the previous frame's reads are still returning. A row is
failed when any of its beats returned an error, or when the slot is
failed and the row lies at or below ``fail_row``.

13.3 Loads and refinement
-------------------------

The loader takes a block from the FIFO when one of its two buffer slots is
free, and reads the B current lines and the window of every refined
reference, one request a cycle on each port, each with the reference's cache
handle. A window is B + 1 or B + 2 lines of B + 1 or B + 2 pixels.

The loader forms the level offset of every refined reference while its
window arrives, as the fine loader does. The central B x B samples begin at
window line and column ``floor((p + 1) / 4) - floor((p - 1) / 4)``, which is 1
when the predictor's fraction is 0 or 3 and 0 otherwise, and they all come
with the first read of a line. Each reference has its own register stage,
adder and 26-bit accumulator, and a load is done two cycles after its last
window read. The offsets travel with the slot to the engine, which copies
them with the predictors and hands the offset of a candidate's reference to
the array with each slice. The loader asserts that every offset is zero when
ANGLES is 1 and lies within plus or minus 65,535, and that a full slot keeps
its offsets. The engine asserts that its copy matches the slot while it
evaluates, and the composer asserts the ANGLES rule again from the context
table.

The engine evaluates the nine candidates of each refined reference in raster
order on its own ``vtnr_sad_array``, one slice a cycle. A candidate outside
``[-4R, 4R]^2`` takes a cycle and is not issued. Two operand stages select the
window lines of the slice and the four samples of each unit. The window
buffers (two slots of three 18 x 18 windows, 31,104 bits) and the current
block buffers (8,192 bits) are flops, because a slice reads up to nine window
lines in one cycle.

The table below gives the cycles per block with an always-hitting cache and
four references, measured by the ``composer_perf*`` tests of ``make test``.
The last two have v1 lost in every block, so every block uses the substitute.

======== ================ ================ =================
Block    Predictors       Cycles per block Limit (0.9 x B^2)
======== ================ ================ =================
8 x 8    Field            38.0             57.6
16 x 16  Field            118.6            230.4
8 x 8    Substitute v1    37.4             57.6
16 x 16  Substitute v1    108.8            230.4
======== ================ ================ =================

14 Spatial Filter
=================

The spatial filter (``vtnr_spatial``) sits between the raster emitter and the
AXI4-Stream output. It takes the emitter's ``px_t`` stream, keeps the four
previous lines in a line store, forms a 5x5 window one column a cycle and
computes the output of the specification's section 8.8 in a pipeline of
twelve registers. The outputs wait in a queue of 16 entries ahead of a head
register that drives the port. A frame with its spatial ENABLE clear passes
straight through. The table below lists its modules.

===================== ========================================================
Module                Content
===================== ========================================================
vtnr_spatial_pkg      Clamp codes, window types and datapath widths
vtnr_spatial_ctrl     Admission, output credits, writer and consumer
                      positions, completion of a frame's last lines, owed
                      pixels, pass-through select
vtnr_spatial_store    Four lane arrays, word assembly, column rotation
vtnr_spatial_window   Entry register, vertical clamp, column sums, window
vtnr_spatial_shape    Activities, means, direction, edge weight, blends and
                      the output register
vtnr_spatial          Connections, output queue and head register, output
                      port select, sent pulses
===================== ========================================================

14.1 Line store
---------------

Lines are counted from reset, and line n is held in lane n mod 4. Each lane is
a ``vtnr_ram_1r1w`` of MAX_WIDTH/4 words of 64 bits, and a word holds four
neighbouring columns of one line. The writer gathers the first three pixels of
a word in a register and writes the word with its fourth pixel or with the
line's last pixel. Columns past the line's end carry stale samples and are
never selected. The reader fetches the same word of all four lanes at once
and rotates the lanes so that entry 0 is the oldest line. The read of word
m + 1 is issued by the column step that uses the last column of word m, and
the read of word 0 of the next line by the step that ends the line, so the
store output holds a word for as long as the steps use it. The read address
is a register that always holds the word the consumer's next read will
fetch, and only the read enable waits for the step, because the address
drives the address pins of every store macro.

A lane is written without reading the others, which is the reason for one
array a lane instead of one 64-bit word a column holding all four lines. Lines
0 and 1 of a frame can therefore trail the completion of the frame before by
any distance, and no read port is needed for them. The table below gives the
store at the two builds. In synthesis the RAM wrapper tiles each lane from
64x64 register-file macros.

=============== ==================== ============ ==========
Build           Lanes x words x bits Bits         Macros
=============== ==================== ============ ==========
Full            4 x 1,024 x 64       262,144      64
Reduced (512)   4 x 128 x 64         32,768       8
=============== ==================== ============ ==========

14.2 Columns and outputs
------------------------

A column step pushes one column into the window. A pixel of line 2 or below
of a frame makes one step, with the four stored samples of its column above
it. Output pixel (x, y) is issued with the step of column x + 2 of line y + 2.
The last two pixels of a line, x = W-2 and W-1, need no column of the next
line, so they are owed at the end of the line and issued by the next two
cycles with advance. A cycle with a step serves an owed pixel from the window
after its push. A cycle without a step serves it from the window as it
stands, with a clamp code (``CLAMP_AHEAD*``) that moves the centre right by
the columns not yet pushed. Owed pixels therefore never wait for a later line
or frame, and no column enters the window out of turn.

The consumer state machine has three states. In ``CONS_INPUT`` every step
comes from an arriving pixel. After the step of the frame's last pixel it
enters ``CONS_COMPLETE`` and makes one step a cycle with advance for output
lines H-2 and H-1, with the bottom rows repeated. It then enters
``CONS_INPUT`` for the next frame at once if that frame's line 1 holds its
first word, or ``CONS_WAIT`` until it does. The read of word 0 for the next
frame's line 2 is issued at that change of state.

Vertical clamping is applied when a column enters the window, from the
output row of its line, and horizontal clamping when the window feeds the
datapath, from the output column. Both select taps, so no sample outside the
frame is used. Every output carries its own context tag, and the datapath
reads STRENGTH, THRESHOLD and GAIN of that context, so the last lines of one
frame and the first lines of the next are each filtered with their own
settings.

14.3 Admission
--------------

The table below gives when a pixel at the input is taken, in filter mode and
with advance. A pixel taken in pass-through mode needs only ``i_m_tready``.

============================== ================================================
Pixel                          Taken when
============================== ================================================
Start of frame, ENABLE set     No filtered frame is waiting to be sent, or the
                               frame before had the same width and fewer than
                               two frames are waiting
Start of frame, ENABLE clear   Never in filter mode. Once no filtered frame is
                               waiting, the pass-through select is set, and the
                               pixel is taken from the next cycle
Line 0 or 1                    Always
Line 2 and below               The consumer is in ``CONS_INPUT``
============================== ================================================

A frame of another width or ENABLE therefore waits until the last pixel of
the frame before is taken at the output. Lines 0 and 1 of a frame overwrite
lanes that the completion of the frame before still reads, but they never
pass it. The completion starts in the cycle after the last pixel of its frame
is taken and makes a step in every cycle with advance, which are the only
cycles in which a pixel is taken, so each of these pixels lies at or behind
the column the completion reads in its own line. In pass-through mode a start of frame
with ENABLE set is held (``o_m_tvalid`` low, ``o_px_ready`` low) and the
select is cleared, so filtering starts one cycle later. The select is a
register and resets to pass-through.

14.4 Datapath
-------------

The table below lists the registers of a pixel's path, from the cycle its
column is taken. The datapath registers have no enable and move in every
cycle. A cycle without a column or an output carries an empty record, and the
window shifts only for a column.

===== ====================== ====================================================
Cycle Register               Content
===== ====================== ====================================================
1     Entry                  Four stored samples, arriving sample, clamp codes
2     Window                 Five clamped columns with their binomial sums
3     Stage 1                Sixteen absolute steps, four directional sums,
                             five column sums, centre sample
4     Stage 2                Activities (18 bits), directional means, m_i
5     Stage 3                Least and greatest activity of each pair, with
                             the mean of the least
6     Stage 4                Contrast, m_d*
7     Stage 5                Excess saturated at 4,096, m_d* - m_i, m_i - q
8     Stage 6                Excess x GAIN
9     Stage 7                (m_d* - m_i) x k
10    Stage 8                a - q, rounded
11    Stage 9                (a - q) x STRENGTH
12    Output                 Output pixel, flags and context
13    Queue                  ``vtnr_fifo`` of 16 entries, pixel, flags, context
14    Head                   Pixel, flags and context at the port
===== ====================== ====================================================

The horizontal clamp is decoded into one-hot column selects as the output
enters the window register, so the window reaches stage 1 through a single
AND-OR level. THRESHOLD, GAIN and STRENGTH of the output's context are copied
one stage ahead of their use, so the context select never precedes the
subtract or a multiply. Each multiply has a stage of its own. Stage 8 forms
a - q in one addition as ``((m_i - q) x 256 + (m_d* - m_i) x k + 128) >> 8``,
which equals the specification's two roundings because m_i - q is an
integer, and the output register forms
``(q x 256 + (a - q) x STRENGTH + 128) >> 8`` likewise. An output pixel
reaches the head register 14 cycles after it is issued, and at full rate the
last pixel of line y leaves 16 cycles after the last pixel of line y + 2 is
taken.

14.5 Flow control, pass-through and reset
-----------------------------------------

The controller counts the outputs issued and not yet taken at the port, and
advance is that count below 16. Every output is issued with advance, so the
queue never fills, and without advance no column step is made, no owed pixel
is served and ``o_px_ready`` is low. ``i_m_tready`` reaches only the head
register, the queue read and the count, so neither advance nor ``o_px_ready``
in filter mode depends on it within the cycle. The count is 14 in steady state
at full rate, so a stream that is taken in every cycle never waits for a
credit. In pass-through mode ``o_m_tvalid`` is
``i_px_valid``, ``o_px_ready`` is ``i_m_tready`` and the payload is ``i_px``,
selected by the pass-through register, with no register on the path.
``o_px_sent``, ``o_frame_sent`` and ``o_frame_sent_ctx`` are registered from
the take at the output port in both modes.

A reset clears the control state, the valid bits of every stage, the queue
pointers, the credit count and the pass-through select, which resets to
pass-through. Store words, gather registers, queue entries and datapath
values are not reset. ``o_m_tvalid`` and
``o_px_ready`` are low in the cycle in which reset is sampled.

14.6 Assertions
---------------

The table below lists the assertions of the filter's modules.

====================== ==================== ====================================
Assertion              Module               Rule
====================== ==================== ====================================
a_px_hold              vtnr_spatial,        A pixel not taken stays with its
                       vtnr_spatial_ctrl    fields
a_axis_hold            vtnr_spatial         An output not taken stays with its
                                            payload
a_bypass_through       vtnr_spatial         In pass-through the handshakes are
                                            the port's own
a_queue_room           vtnr_spatial         An output never meets a full queue
a_queue_bound          vtnr_spatial         Queue and head hold at most 16
                                            pixels
a_filter_empty_in\_    vtnr_spatial         Pass-through starts with the
bypass                                      datapath, queue and head empty
a_credit_bound         vtnr_spatial_ctrl    At most 16 outputs are issued and
                                            not taken
a_credit_stall         vtnr_spatial_ctrl    Without advance no output, step or
                                            filtered pixel is taken
a_read_word            vtnr_spatial_ctrl    The read address register holds
                                            the word of the consumer's next
                                            read
a_select_clamp         vtnr_spatial_window  The one-hot selects give the
                                            clamped window of the output
a_no_overtake          vtnr_spatial_ctrl    A pixel of lines 0 and 1 taken
                                            during the completion lies at or
                                            behind the column it steps
a_sof_behind           vtnr_spatial_ctrl    A start of frame taken during the
                                            completion comes with a step
a_step_position        vtnr_spatial_ctrl    An arriving step is the consumer's
                                            column and line, and writes the
                                            lane the step takes as newest
a_step_word            vtnr_spatial_ctrl    The store output holds the word of
                                            every step
a_write_after_read     vtnr_spatial_ctrl    A word of a line with steps is
                                            written while the store output
                                            holds it, so after its last read
a_write_behind\_       vtnr_spatial_ctrl    A word written in the completion's
completion                                  line has been read by the
                                            completion
a_complete_bound       vtnr_spatial_ctrl    A frame's last output is issued
                                            by the (2W + 2)-th cycle of advance
                                            after its last pixel is taken
a_one_output           vtnr_spatial_ctrl    No step issues two outputs
a_frames_bound         vtnr_spatial_ctrl    At most two filtered frames wait
a_eol_position,        vtnr_spatial_ctrl    The input flags match the frame
a_eof_position                              size
a_output_in_window     vtnr_spatial_shape   Every output lies between the
                                            least and greatest window sample
====================== ==================== ====================================
