====================================
Villach-TNR Microarchitecture
====================================

1 Design
========

The block is one pipeline on one clock. The input stage collects block row k
of the current frame in the line buffer, the block chain walks the blocks of
row k from left to right, the filter writes each finished block back over its
current pixels, and the emitter sends row k once every block of it is written
back. History frames, their decimated copies and their vector fields are
written to DRAM through the DMA and read back through the tile cache and the
two bands. Every frame carries a context, a copy of its committed register
set and its references, which every unit looks up by a two-bit tag.

The types named below are defined in ``rtl/vtnr_pkg.sv``. Every module port
list in ``rtl/`` is the contract between units.

2 Units
=======

The table below lists the units, their modules and the state each one owns.

================== ========================= ==================================
Unit               Modules                   Owns
================== ========================= ==================================
Registers          vtnr_regs                 Live set, STATUS, IRQ_ENABLE
Frame sequencer    vtnr_seq                  Contexts, slots, history list,
                                             commit counters, block scheduler
AXI4 DMA           vtnr_dma                  Read and write engines, ID table,
                                             outstanding pool
Input stage        vtnr_input,               Input slice, frame-length checker,
                   vtnr_input_slice          decimator, block sums
Line buffer        vtnr_linebuf              48 lines of SRAM, port arbiter
History write-out  vtnr_writeout             Strip write-out, line release
Field join         vtnr_field_join           Field items waiting for their
                                             block records
Field writer       vtnr_field_writer         Field entry write-back
Tile cache         vtnr_cache                Four per-reference tile caches
Confidence         vtnr_confidence           Exclusion and scene-cut counters
Warp               vtnr_warp                 Source windows, bilinear units
Filter             vtnr_filter, vtnr_median, Two median lanes, two blend lanes,
                   vtnr_blend                write-back assembly
Emitter            vtnr_emitter              Raster read-out, AXI4-Stream out
Statistics         vtnr_stats                Fill and read banks, mean divider
================== ========================= ==================================

The coarse and fine estimators and the composer are not yet present. The
scheduler's descriptors go straight to the confidence unit with zero vectors,
and the estimator ports of the cache, the line buffer and the DMA are tied off
in ``vtnr_top``.

3 Shared State
==============

3.1 Context table
-----------------

The sequencer exports ``o_ctx_table``, four ``ctx_t`` entries. An entry is
written at a granted start of frame, before ``o_sof_grant`` is seen by the
input stage, and stays constant until the frame has been emitted and every
write of the frame has been answered. ``geom`` holds the derived geometry of
``vtnr_pkg::geom_of``. ``ref_slot[k]`` is the slot of reference index k and
``ref_avail[k]`` is set for k below ``num_refs``. Tags are given round robin,
and a start of frame waits while the next tag is still in use.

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

3.3 Slot holds
--------------

A slot is held while its own frame is writing (from allocation until the last
write of the frame is answered), while a frame in the block references it
(from that frame's start of frame to its last filtered block), and while a
read burst to it is in flight (``o_rd_issue`` to ``o_rd_done`` of the DMA). A
slot is free when nothing holds it. Frame n uses slot n mod 6.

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
* The emitter releases the lines of a row after sending them, the write-out
  releases them after reading the whole row, and each reports the number of
  ring lines released since reset.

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

The video input passes through a two-beat register slice (vtnr_input_slice) in
the input stage.
``o_s_axis_tready`` is driven by a flip-flop and is gated only by the reset
and, between frames, by ENABLE and the commit state. TREADY is held low behind
a beat with TUSER or TLAST until the stage has consumed it, so the stage always
knows whether a frame has ended before another beat enters. This costs one
cycle of TREADY low after every TLAST beat.

Between frames a beat is taken only after it has been presented for one cycle
without TUSER. A beat that is not taken must be presented again unchanged, so
its TUSER is known from a register. A start of frame therefore stays at the
port until its grant, and beats between frames are discarded at most every
other cycle. Within a frame the slice takes beats at full rate before their
TUSER is seen. A full line ring or the in-flight limit reaches TREADY only once
the slice is full, which is up to two beats later.

This leaves one known difference from section 5.1 of the specification. A
beat with TUSER that arrives before the end of a frame (a malformed frame) is
taken into the slice at full rate, so it is accepted at the port before the
start-of-frame steps rather than after them. Its frame still waits for ENABLE
and takes the set committed at its grant. A TREADY driven by a flip-flop at
full rate cannot avoid this, because the TUSER of a new beat is not known
before the beat is taken.

The filter pulses ``o_row_filtered`` with the row's ``row_t`` once the last
word of the row has been written back, and ``o_frame_filtered`` once the last
block of the frame has.

6 Tile Cache
============

Each reference index has its own cache of 16x8-pixel tiles: one strip of 16
pixels by 8 lines, refilled by one 8-beat burst. A read request gives a
context and a signed pixel position (x, y). The response gives the 17 pixels
from (x, y) to (x + 16, y), with x and y each clamped into the frame of that
reference, and an ``outside`` flag per pixel and ``line_outside`` for the
unclamped position. ``poison`` is set per pixel when the tile that the pixel
was read from came from a failed burst, or lies at or below ``fail_row`` of a
failed slot.
Responses of one port return in request order. A refill waits until the
slot's pixel commit counter covers the tile. A post names a window that will
be read soon; the cache may refill its tiles early or drop the post.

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
STATS_READY is raised one cycle later. ``vtnr_top`` merges this event into the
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
them failed and ``resp`` holding the first failed response. ``o_rd_issue`` and ``o_rd_done`` report each read burst's address
issue and last beat with its slot.

On the read side a request splitter steps to its next burst in the cycle after
its grant and takes no part in arbitration in that cycle, so one requester
issues at most one burst every two cycles. The pool count and the burst record
are taken at the grant. A splitter takes its next request in the cycle after
the grant of its last burst.
