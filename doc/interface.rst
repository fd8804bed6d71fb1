==========================================
Villach-TNR Interface Specification
==========================================

1 Overview
==========

Villach-TNR filters one ultrasound B-mode video stream. Every output pixel is
the median of the current pixel and up to four motion-compensated pixels of
the previous frames, blended with the current pixel by a persistence weight.
Frames arrive and leave on AXI4-Stream, history frames and their vector fields
are kept in DRAM behind an AXI4 manager port, and software controls the block
through APB4 registers and one level interrupt.

All ports belong to one clock, ``i_clk`` (320 MHz), and one synchronous
active-low reset, ``i_rst_n``. Every rule in this document that can be checked
at the ports is normative. The output frames, the vector fields written to
DRAM, the statistics and the status bits are a function of the input frames,
the register writes and the error responses of the memory alone, and never of
the memory's timing, except where a section says otherwise.

2 Ports
=======

2.1 Clock and reset
-------------------

The table below lists the clock and reset.

============== ===== ===== ==========================================
Port           Dir   Width Description
============== ===== ===== ==========================================
i_clk          in    1     Clock for every port
i_rst_n        in    1     Synchronous reset, active low
============== ===== ===== ==========================================

2.2 Video in
------------

The table below lists the input stream, an AXI4-Stream subordinate.

================= ===== ===== ==========================================
Port              Dir   Width Description
================= ===== ===== ==========================================
i_s_axis_tvalid   in    1     Pixel valid
o_s_axis_tready   out   1     Pixel accepted when high with TVALID
i_s_axis_tdata    in    16    Sample, right-aligned
i_s_axis_tuser    in    4     Start of frame and steering index
i_s_axis_tlast    in    1     Last pixel of a line
================= ===== ===== ==========================================

A sample is masked to the configured depth when it is accepted
(``p = tdata & (2^D - 1)`` for a depth of D bits). Bits above the depth are
ignored.

TUSER bit 0 marks the first pixel of a frame. Wherever this document speaks
of TUSER alone, bit 0 is meant. Bits 3:1 carry the frame's steering index
(0 to 7) and are taken on the start-of-frame beat only, when the beat is
accepted. They are ignored on every other beat, and the steering index is
ignored while the frame's ANGLES is 1 (section 6.6).

2.3 Video out
-------------

The table below lists the output stream, an AXI4-Stream manager.

================= ===== ===== ==========================================
Port              Dir   Width Description
================= ===== ===== ==========================================
o_m_axis_tvalid   out   1     Pixel valid
i_m_axis_tready   in    1     Pixel taken when high with TVALID
o_m_axis_tdata    out   16    Filtered sample, right-aligned, upper bits 0
o_m_axis_tuser    out   1     First pixel of a frame
o_m_axis_tlast    out   1     Last pixel of a line
================= ===== ===== ==========================================

Every frame is sent as exactly width x height pixels in raster order, with
TUSER on the first pixel and TLAST on the last pixel of every line, whatever
the shape of the input frame was. With the spatial filter enabled the pixels
are those of section 8.8, and otherwise those of section 8.6. Once TVALID is high it stays high, with
TDATA, TUSER and TLAST stable, until TREADY is high.

2.4 AXI4 manager
----------------

The table below lists the memory port. Signals not listed (region, user) are
not present and are taken as zero.

================= ===== ===== ==========================================
Port              Dir   Width Description
================= ===== ===== ==========================================
o_m_axi_awid      out   4     Write ID, one per write requester
o_m_axi_awaddr    out   40    Write burst address, 32-byte aligned
o_m_axi_awlen     out   8     Beats minus one, at most 15
o_m_axi_awsize    out   3     Always 5 (32 bytes)
o_m_axi_awburst   out   2     Always 1 (INCR)
o_m_axi_awlock    out   1     Always 0
o_m_axi_awcache   out   4     Always 4'b0011
o_m_axi_awprot    out   3     Always 3'b000
o_m_axi_awqos     out   4     Always 0
o_m_axi_awvalid   out   1     Write address valid
i_m_axi_awready   in    1     Write address taken
o_m_axi_wdata     out   256   Write data
o_m_axi_wstrb     out   32    Always all ones
o_m_axi_wlast     out   1     Last beat of a burst
o_m_axi_wvalid    out   1     Write data valid
i_m_axi_wready    in    1     Write data taken
i_m_axi_bid       in    4     Response ID
i_m_axi_bresp     in    2     Response
i_m_axi_bvalid    in    1     Response valid
o_m_axi_bready    out   1     High from the first cycle after reset
o_m_axi_arid      out   4     Read ID, one per read requester
o_m_axi_araddr    out   40    Read burst address, 32-byte aligned
o_m_axi_arlen     out   8     Beats minus one, at most 15
o_m_axi_arsize    out   3     Always 5
o_m_axi_arburst   out   2     Always 1 (INCR)
o_m_axi_arlock    out   1     Always 0
o_m_axi_arcache   out   4     Always 4'b0011
o_m_axi_arprot    out   3     Always 3'b000
o_m_axi_arqos     out   4     Always 0
o_m_axi_arvalid   out   1     Read address valid
i_m_axi_arready   in    1     Read address taken
i_m_axi_rid       in    4     Read data ID
i_m_axi_rdata     in    256   Read data
i_m_axi_rresp     in    2     Read response per beat
i_m_axi_rlast     in    1     Last beat of a burst
i_m_axi_rvalid    in    1     Read data valid
o_m_axi_rready    out   1     High from the first cycle after reset
================= ===== ===== ==========================================

The read IDs are 0 to 3 for the tile caches of references 1 to 4, 4 for the
decimated band and 5 for the field band. The write IDs are 0 for frame strips,
1 for decimated lines and 2 for field entries. The block has at most 32 read
bursts and 16 write bursts outstanding. No burst crosses a 4 KB boundary.
Write data is sent in the order of the write addresses, with the beats of one
burst together and the last one marked by WLAST. WVALID never waits for
AWREADY, so the data of a burst can be sent before, with or after its address,
and a memory may hold AWREADY low until it has seen WVALID. Valid signals
follow the AXI4 rules: once high they stay high with a stable payload until
the matching ready.

The memory may return read data of different IDs in any order and may
interleave beats of different IDs. Beats of one ID return in address order.
A response of SLVERR or DECERR on any beat of a read burst marks the whole
burst as failed, and a response of SLVERR or DECERR on a write burst marks
that burst as failed. Section 9 gives the outcome. EXOKAY is treated as OKAY.

2.5 APB4
--------

The table below lists the register port, an APB4 subordinate.

================= ===== ===== ==========================================
Port              Dir   Width Description
================= ===== ===== ==========================================
i_apb_psel        in    1     Select
i_apb_penable     in    1     Access phase
i_apb_pwrite      in    1     Write
i_apb_paddr       in    12    Byte address, bits 1:0 ignored
i_apb_pwdata      in    32    Write data
i_apb_pstrb       in    4     Byte strobes of a write
i_apb_pprot       in    3     Ignored
o_apb_prdata      out   32    Read data, valid in the access phase
o_apb_pready      out   1     Always high, no wait states
o_apb_pslverr     out   1     Error, valid in the access phase
================= ===== ===== ==========================================

PSLVERR is high in the access phase of a read or write of an unmapped address
and of a write to a read-only register. It is also high in the access phase of
every transfer during which ``i_rst_n`` is low in the setup phase or in the
access phase (section 3). A failed write changes nothing, and a failed read
returns zero. Writes honour PSTRB byte by byte. Read data holds the register
state of the setup phase.

2.6 Interrupt
-------------

``o_irq`` is high while any bit of STATUS is set whose bit in IRQ_ENABLE is
set. It is registered and follows a change of STATUS or IRQ_ENABLE one cycle
later.

3 Reset
=======

The reset is synchronous. While ``i_rst_n`` is low, and in the cycle in which
it is sampled low, ``o_s_axis_tready`` and every valid output
(``o_m_axis_tvalid``, ``o_m_axi_awvalid``, ``o_m_axi_wvalid``,
``o_m_axi_arvalid``) are low. ``o_m_axi_bready``, ``o_m_axi_rready`` and
``o_irq`` come from flip-flops and have no path from ``i_rst_n``. They are
low from the first clock edge at which ``i_rst_n`` is sampled low, and the
two ready outputs rise at the first edge at which it is sampled high. AXI4
leaves the ready outputs free during reset, and the memory is reset with the
block. A reset clears the whole block. The registers return to their reset
values, every slot is free, the history list is empty, and all frames in
flight are lost without output. The memory must be reset with the block, as
AXI4 requires, because responses to bursts issued before the reset are not
expected afterwards.

PREADY stays high in reset, and no APB transfer completes with OKAY while
``i_rst_n`` is low. A transfer is failed with PSLVERR (section 2.5) when
``i_rst_n`` is low in either of its phases, the cycle in which it is first
sampled low and the last cycle of reset included. The block takes an APB
access whose setup phase is the first cycle after reset ends. The stream
and memory ports stay idle until software has set ENABLE and a commit has
been accepted (section 5).

4 Registers
===========

4.1 Register map
----------------

The table below gives the register map. Offsets are byte addresses. Every
register is 32 bits wide, and bits not listed read as zero and ignore writes.

======= ================ ====== =============================================
Offset  Name             Access Description
======= ================ ====== =============================================
0x000   ID               RO     0x5654_4E52
0x004   VERSION          RO     0x0001_0100
0x008   CTRL             RW     Enable, commit and flush
0x00C   STATUS           W1C    Event bits
0x010   IRQ_ENABLE       RW     Interrupt enable per STATUS bit
0x014   STATE            RO     Active configuration and pending requests
0x018   READ_ERR         RO     Last read error
0x01C   WRITE_ERR        RO     Last write error
0x020   SIZE             RW     Frame width and height
0x024   FORMAT           RW     Depth, block size, range, history, angles
0x028   FILTER           RW     Exclusion multiple, cut fraction, penalty
0x02C   BLEND            RW     Persistence weight
0x030   SPATIAL          RW     Spatial filter enable and strength
0x034   SPATIAL_EDGE     RW     Spatial filter edge threshold and gain
0x040   SLOT0_LO         RW     Slot 0 base, address bits 31:12
0x044   SLOT0_HI         RW     Slot 0 base, address bits 39:32
0x048   SLOT1_LO         RW     Slot 1 base, likewise up to slot 5
...     ...              ...    ...
0x06C   SLOT5_HI         RW     Slot 5 base, address bits 39:32
0x400   STATS[0..255]    RO     Statistics window, section 8.7
======= ================ ====== =============================================

4.2 Fields
----------

The table below gives every field, its reset value and its access.

============ ======= ============== ===== ====== ==================================
Register     Bits    Field          Reset Access Meaning
============ ======= ============== ===== ====== ==================================
VERSION      7:0     PATCH          0     RO     Patch level, 0
VERSION      15:8    MINOR          1     RO     Minor release, 1 for 1.1
VERSION      31:16   MAJOR          1     RO     Major release, 1 for 1.1
CTRL         0       ENABLE         0     RW     Block may start frames
CTRL         1       COMMIT         0     W1S    Commit request, cleared when taken
CTRL         2       FLUSH          0     W1S    Flush request, cleared when taken
STATUS       0       FRAME_DONE     0     W1C    A frame's last pixel was sent
STATUS       1       SCENE_CUT      0     W1C    A frame was declared a scene cut
STATUS       2       LENGTH_ERR     0     W1C    A malformed input frame
STATUS       3       READ_ERR       0     W1C    A read burst failed
STATUS       4       WRITE_ERR      0     W1C    A write burst failed
STATUS       5       CONFIG_ERR     0     W1C    A commit was refused
STATUS       6       STATS_READY    0     W1C    A statistics bank was filled
STATUS       7       ANGLE_ERR      0     W1C    A steering index was refused
IRQ_ENABLE   7:0     IRQ_ENABLE     0     RW     One bit per STATUS bit
STATE        0       ACTIVE         0     RO     A configuration is in effect
STATE        1       COMMIT         0     RO     Commit request pending
STATE        2       FLUSH          0     RO     Flush request pending
STATE        31:16   FRAME_COUNT    0     RO     Frames started since reset
READ_ERR     15:0    FRAME          0     RO     Frame number charged
READ_ERR     17:16   REF            0     RO     Reference index (0 is t-1)
READ_ERR     19:18   RESP           0     RO     Response of first failing beat
READ_ERR     22:20   SLOT           0     RO     Slot read
WRITE_ERR    15:0    FRAME          0     RO     Frame number written
WRITE_ERR    19:18   RESP           0     RO     Response
WRITE_ERR    22:20   SLOT           0     RO     Slot written
SIZE         12:0    WIDTH          64    RW     Pixels per line, 64 to 4096
SIZE         28:16   HEIGHT         64    RW     Lines per frame, 64 to 4096
FORMAT       1:0     DEPTH          0     RW     0: 8, 1: 10, 2: 12, 3: 16 bits
FORMAT       4       BLOCK16        1     RW     1: 16x16 blocks, 0: 8x8
FORMAT       12:8    RANGE          16    RW     Search range, 4 to 16 pixels
FORMAT       18:16   HISTORY        5     RW     History depth, 1 to 5 frames
FORMAT       22:20   ANGLES         1     RW     Steering angles K, 1 to 5
FILTER       7:0     EXCL_MULT      48    RW     Exclusion multiple, 4 fraction bits
FILTER       15:8    CUT_FRACTION   128   RW     Scene-cut fraction over 256
FILTER       23:16   PENALTY        8     RW     Coarse vector penalty, section 8.2
BLEND        8:0     WEIGHT         256   RW     Persistence weight, 0 to 256
SPATIAL      0       ENABLE         0     RW     Spatial filter on
SPATIAL      24:16   STRENGTH       256   RW     Filter strength, 0 to 256
SPATIAL_EDGE 15:0    THRESHOLD      32    RW     Contrast threshold, sample units
SPATIAL_EDGE 23:16   GAIN           64    RW     Edge gain, 4 fraction bits
SLOTn_LO     31:12   BASE_LO        0     RW     Base address bits 31:12
SLOTn_HI     7:0     BASE_HI        0     RW     Base address bits 39:32
============ ======= ============== ===== ====== ==================================

A slot base is 4 KB aligned because address bits 11:0 are not implemented.
Writing 1 to COMMIT or FLUSH sets the request, and writing 0 has no effect. A
read of CTRL returns the pending requests in bits 1 and 2. Writing 1 to a
STATUS bit clears it. If an event sets a STATUS bit in the same cycle as a
write clears it, the bit stays set. A STATUS bit and its record are set at
most 64 cycles after the event that causes it: the last pixel of the frame
sent (FRAME_DONE, and at the latest SCENE_CUT, LENGTH_ERR and STATS_READY of
that frame), the last beat of a failed read burst, a failed write response,
or the start-of-frame steps (CONFIG_ERR, ANGLE_ERR).

4.3 Live and committed sets
---------------------------

SIZE, FORMAT, FILTER, BLEND, SPATIAL, SPATIAL_EDGE and the slot bases form
the live set. Writes to
the live set take effect only through a commit. Software may write them at
any time, and a write never changes a frame that has already started.

5 Enable, Commit and Flush
==========================

5.1 Start of frame
------------------

A start of frame is a beat presented with TVALID and TUSER high while the
input is between frames. At each start of frame, and before the beat is
accepted, the block takes the following steps in order.

1. If ENABLE is low, the beat is not accepted, and the block waits.
2. If COMMIT is set, the live set is checked (section 5.2). A set that passes
   becomes the committed set, and ACTIVE is set. A set that fails is refused
   whole, the previous committed set stays, and CONFIG_ERR is set. COMMIT is
   cleared in either case. The live set is sampled in one cycle, and a write
   in that cycle is not part of the commit.
3. If no committed set exists, the beat is not accepted, and the block waits
   for another commit.
4. The flush causes are applied (section 6.3), and FLUSH is cleared if it was
   set.
5. The frame is given its slot and its references (section 6). If its slot is
   not yet free, the beat is not accepted until it is.
6. The beat is accepted as pixel (0, 0) of the frame, which keeps the
   committed set as its own for its whole life.

A frame's settings are therefore those committed at its own start of frame,
and a commit never changes a frame that has started.

While ENABLE is high and COMMIT is set or ACTIVE is high, the block accepts
and discards every beat that arrives between frames without TUSER. This lets
the block start while the source is in mid-frame. While ENABLE is low, or
neither COMMIT nor ACTIVE is set, TREADY stays low between frames. Clearing
ENABLE stops the block at the next start of frame, and frames already started
are completed. A write that clears ENABLE stops acceptance between frames
within two cycles of its access phase.

A beat with TUSER that arrives while a frame is being received, before its
last pixel (the third case of section 9.1), is accepted when it arrives,
whatever the state of ENABLE and COMMIT. Input TREADY is driven by a
flip-flop, and such a beat cannot be told from a pixel before it is taken. The
block holds the beat with TREADY low, fills the rest of the current frame, and
then takes steps 1 to 6 for the held beat as for a start of frame presented
between frames. The held beat therefore waits for ENABLE, a committed set and
its slot, and its frame takes the set committed when these steps are taken. A
commit or flush written while a cut frame is filled may be taken by the held
beat's steps or by the next start of frame. A beat with TUSER that arrives
past the width of a complete line is a dropped pixel (section 9.1) and starts
no frame.

5.2 Commit check
----------------

A live set passes the check when every condition below holds.

* WIDTH and HEIGHT are each from 64 to 4096 (or the maximum width and height
  of the instance, when smaller).
* RANGE is from 4 to 16, HISTORY and ANGLES are each from 1 to 5, and
  WEIGHT and STRENGTH are each at most 256.
* The six slots do not overlap at the committed size. Slot i covers
  ``[base_i, base_i + slot_size)`` with slot_size from section 7.1, and every
  slot lies below 2^40.

DEPTH, BLOCK16, EXCL_MULT, CUT_FRACTION, PENALTY, the spatial ENABLE,
THRESHOLD and GAIN take every value.

6 Frames, Slots and History
===========================

6.1 Frame numbers and slots
---------------------------

Every accepted start of frame begins a frame. Frames are numbered from 0 after
reset, and FRAME_COUNT holds the number of frames begun. Frame n is written to
slot ``n mod 6``. A slot is free when no frame in the block still reads it and
its previous frame's writes have all been answered. A start of frame waits
until its slot is free.

6.2 History list and references
-------------------------------

The history list holds up to four earlier frames, newest first. A frame enters
the list when its last line has been accepted, unless it was malformed or its
steering index was out of range (section 6.6). With ANGLES at 1 a frame uses
``min(HISTORY - 1, L)`` references, where L is the length of the list at its
start of frame after the flush causes are applied. With ANGLES from 2 to 5
the references are those of section 6.6. Reference k is present for every
block of the frame, and its valid flag in the field entry can be set, exactly
when k is at most the number of references.
Reference k (k = 1 to 4) of frame t is the k-th entry of the list, which is
frame t-k unless a flush intervened. In vectors, fields and statistics,
reference k is numbered k-1 (index 0 is frame t-1).

6.3 Flush
---------

At a start of frame the history list is emptied when any of the following
holds.

* FLUSH is set.
* The committed WIDTH, HEIGHT, DEPTH, BLOCK16 or ANGLES of this frame differs
  from that of the previous frame.
* Any slot base of this frame differs from that of the previous frame. Such a
  start of frame also waits until every earlier frame has been sent and every
  read and write of the old bases has been answered.
* The previous frame was malformed (section 9.1), including a frame followed
  by extra lines.

The first frame after reset starts with an empty list. Section 6.6 adds two
flush causes when ANGLES is 2 or more.

6.4 Scene cut
-------------

When frame t is declared a scene cut (section 8.4), every block of frame t+1
excludes references 2 to 4, and at the start of frame t+2 every frame older
than t is removed from the list, so frame t+2 references frames t+1 and t.
If frame t's decision is not yet known at frame t+2's start of frame, that
start of frame waits for it.

6.5 Failed slots
----------------

A write burst that fails marks its slot failed from the block row that the
burst belongs to. The frame keeps its position in the history list, so
reference k always names the same frame. Every later read of that slot's
frame at or below the failed block row, and of its decimated lines and field
entries for those rows, is treated as a failed read (section 9.2), without
setting READ_ERR or its record. A field burst that starts in the half beat
shared with the previous block row belongs to that previous row, because a
failed burst leaves the whole beat undefined. A failed slot is cleared when the slot is written by a new frame.

A read of a row waits only for the writes of its own region up to that row
(section 9.3), so a write of another region to the same or an earlier row
can still be unanswered when the read is issued. If that write then fails, only the
reads issued after its response are treated as failed. This is the one case
in which the outcome depends on the memory's timing (section 1), and it
needs a write response later than about one frame period.

6.6 Steered-angle sequence
--------------------------

With ANGLES (K) from 2 to 5 the source sends frames at K steering angles in a
fixed cycle, and every frame carries its steering index in TUSER bits 3:1
(section 2.2). The rules below then hold. They are applied at the start of
frame together with the flush causes of section 6.3 (step 4 of section 5.1),
after those causes have been applied, and they use K and the index of the
frame being started. The frame distance of a list entry is the frame number of
the frame being started minus that of the entry.

==================== ===========================================================
Item                 Rule
==================== ===========================================================
References           The list entries within frame distance K - 1, newest
                     first. HISTORY is not used
Sequence             While the list is not empty, the index must equal (index
                     of the newest entry + its frame distance) mod K
Sequence break       ANGLE_ERR is set and the list is flushed, so the frame uses
                     no references. The frame enters the list as usual and
                     starts a new cycle
Index of K or more   ANGLE_ERR is set and the list is flushed, so the frame
                     uses no references. It does not enter the list
==================== ===========================================================

A frame whose index is refused is otherwise processed and sent as usual. The
list holds frames of one K only, because a change of ANGLES flushes it, so no
two references of a frame share a steering index. Every case that keeps a
frame out of the list also flushes it, so a non-empty list always starts with
frame t-1 at distance 1, and a frame dropped at the source costs one cycle of
the sequence. With K = 1 the index is ignored and ANGLE_ERR is never set.

7 Frame Storage
===============

7.1 Slot regions
----------------

A slot holds three regions: the frame in strip layout, its 4x4-decimated copy
in raster layout and its vector field. Their offsets depend on the committed
size of the frame written to the slot. With W the width, H the height and B
the block size, the table below gives the quantities used.

================ ===============================================
Quantity         Value
================ ===============================================
strips           ceil(W / 16)
height_pad       H rounded up to a multiple of 16
blocks_x         ceil(W / B)
blocks_y         ceil(H / B)
dec_width        ceil(W / 4)
dec_height       ceil(H / 4)
dec_stride       ceil(dec_width / 16) beats
frame_pages      ceil(strips x height_pad x 32 / 4096)
dec_pages        ceil(dec_height x dec_stride x 32 / 4096)
field_pages      ceil(blocks_x x blocks_y x 16 / 4096)
slot_size        (frame_pages + dec_pages + field_pages) x 4096
================ ===============================================

7.2 Frame region
----------------

Pixel (x, y) is stored as a 16-bit little-endian word at byte address
``base + (floor(x / 16) x height_pad + y) x 32 + (x mod 16) x 2``. Each strip
line is one 256-bit beat with pixel x mod 16 = 0 in bits 15:0. The stored
value is the masked input pixel, not the filtered one. Columns beyond W-1 in
the last strip hold a copy of pixel (W-1, y), and lines from H to the end of
the last block row hold a copy of line H-1. Lines below the last block row
are not written.

7.3 Decimated region
--------------------

The decimated copy starts at ``base + frame_pages x 4096``. Sample (xd, yd) is
stored at ``+ yd x dec_stride x 32 + xd x 2``. Its value is

``d(xd, yd) = (sum of p(min(4xd + i, W-1), min(4yd + j, H-1)) for i, j in 0..3 + 8) >> 4``

where p is the masked input pixel. Samples beyond dec_width - 1 in the last
beat of a line are written as zero.

7.4 Field region
----------------

The field starts at ``base + (frame_pages + dec_pages) x 4096``. The entry of
block (bx, by) is 16 bytes at ``+ (by x blocks_x + bx) x 16``. The table below
gives its layout.

======== ====================================================
Bytes    Content
======== ====================================================
0, 1     Vector to reference index 0, x then y
2, 3     Vector to reference index 1
4, 5     Vector to reference index 2
6, 7     Vector to reference index 3
8        Bits 3:0 valid flags per reference index, bits 7:4 zero
9 to 15  Zero
======== ====================================================

Vector components are signed 8-bit quarter pixels. The valid flag of index k
is set when reference k+1 is available for the block (section 8.4).

8 Processing
============

8.1 Geometry
------------

The frame is divided into blocks of B x B pixels (B = 8 or 16), blocks_x per
row and blocks_y rows. Blocks at the right and bottom edges may be partial.
Wherever a block's pixel (x, y) lies outside the frame, the nearest frame
pixel ``p(min(x, W-1), min(y, H-1))`` is used for every computation of
sections 8.2 to 8.4, and no output is produced for it.

8.2 Motion vectors
------------------

A vector (vx, vy) is in quarter pixels and maps current pixel (x, y) to the
reference position (x + vx/4, y + vy/4). Every component lies in
``[-4R, 4R]``, R being RANGE. Reference samples outside the frame are clamped
to the nearest edge sample for matching (never for the warp, section 8.5).

Interpolated reference samples use the warp formula of section 8.5 with the
clamped samples.

The SAD of a block against a reference at vector v is the sum over the B x B
block pixels of ``|p(x, y) - r(x + vx/4, y + vy/4)|``, with p edge-replicated
as in section 8.1 and r the clamped, interpolated reference. For a block
pixel outside the frame, p is the nearest frame pixel while the reference
position keeps the pixel's own coordinates, and each of its samples is
clamped.

The decimated band of frame t-1 is read only for frames with at least one
reference, and its field band only for frames with at least two.

Candidate order. Within each search step, the best candidate has the lowest
cost. Among equal costs the one with the smaller ``|vx| + |vy|`` wins, and
among those the first in raster order (vy ascending, then vx ascending).

Coarse search. The current block's decimated support depends on the block
size. The table below gives its samples, each clamped into the decimated
frame, and their count N.

===== ========================== ================ ===
B     Columns xd                 Rows yd          N
===== ========================== ================ ===
16    ``4bx + i``, i in 0..3     ``4by + j``      16
8     ``2bx - 3 + i``, i in 0..7 ``2by - 2 + j``  32
===== ========================== ================ ===

In both cases j is in 0..3. At B = 8 the support holds the block's own two
decimated rows and the two rows above it, and the block's two decimated
columns with three more on each side. The reference is the decimated copy of
frame t-1. For a support sample at (xd, yd), its position after clamping, the
reference sample of candidate (cx, cy) is taken at ``(xd + cx, yd + cy)`` and
clamped into the decimated frame as well. With C = ceil(R / 4), every
decimated displacement (cx, cy) in ``[-C, C]^2`` is evaluated with the cost

``SAD_d + Pen x (|cx - px| + |cy - py|)``, with
``Pen = PENALTY x 2^(D - 8) x N / 16``,

where SAD_d is the sum of absolute differences over the N support samples, D
the sample depth in bits and (px, py) the block's coarse prediction. The
scaling keeps one PENALTY value at the same weight against SAD_d for every
depth and both block sizes. PENALTY 0 gives the plain full search.

Coarse prediction. The coarse vectors of the block row above are kept (up to
512 entries), and each is replaced by the current row's winner as soon as that
is decided. In the first block row of a frame the prediction is the coarse
vector of the block to the left, and (0, 0) for the first block. In every
later row it is the component-wise median of the coarse vectors of the block
to the left (L), the block above (A) and the block above and to the right
(AR). In the first column L is replaced by A, and in the last column AR is
replaced by A. A block whose coarse result is lost (its decimated band lines
contain a sample of a failed burst, section 9.2) counts as (0, 0) wherever it
is a neighbour. The prediction never uses the vectors of an earlier frame.

Sub-sample offset. The coarse search also keeps the plain decimated SAD
``S(cx, cy)`` of every candidate, without the penalty. For the winner
(cx, cy), per axis, let S0 be the winner's plain SAD and S- and S+ those of
its two neighbours at -1 and +1 decimated pixel on that axis, the other
component unchanged. The offset o of that axis, in full pixels, is zero
unless all of the following hold: both neighbours lie in ``[-C, C]`` on that
axis, ``S0 <= S-``, ``S0 <= S+``, and ``den = S- + S+ - 2 x S0 > 0``. When they
hold, o is ``2 x (S- - S+) / den`` rounded to the nearest integer with ties
toward zero. With ``n = |S- - S+|`` this is

============================== ============================
Condition                      o
============================== ============================
``4n <= den``                  0
``den < 4n <= 3 x den``        ``sign(S- - S+)``
``4n > 3 x den``               ``2 x sign(S- - S+)``
============================== ============================

The rule bounds ``n`` by ``den``, so o lies in -2 to 2. The offset is 4 times
the vertex of the parabola through the three SADs, which lies at
``(S- - S+) / (2 x den)`` decimated pixels.

Fine search. The centre is ``c = clamp(4 x (cx, cy) + (ox, oy), -R, R)`` in
full pixels per component. Round 1 evaluates every full-pixel position ``c + (dx, dy)``,
dx and dy in -2..2, that lies in ``[-R, R]^2``. Round 2 evaluates the winner
of round 1 and its 8 half-pixel neighbours (steps of 2 quarter pixels), and
round 3 the winner of round 2 and its 8 quarter-pixel neighbours, each only
where it lies in ``[-4R, 4R]^2``. The cost is the SAD. The winner of round 3
is v1, the vector to reference index 0, and its SAD is SAD_0.

Composition. For references 2 to 4 the block centre
``(bx x B + B/2 + floor(v1x / 4), by x B + B/2 + floor(v1y / 4))``, clamped
into the frame, lies in block (ex, ey) of frame t-1. With e its field entry,
the predictor for reference k is ``v1 + e.vec[k-2]`` when e.valid[k-2] is set
and ``k x v1`` otherwise, clamped per component to ``[-4R, 4R]``. It is then
refined over its 3 x 3 quarter-pixel neighbourhood against frame t-k, within
``[-4R, 4R]^2``, with the SAD as cost. The winner is the vector to reference
index k-1 and its SAD is SAD_(k-1).

References are counted by frame distance. Reference k of frame t is frame
t-k (section 6.2), so ``e.vec[k-2]``, frame t-1's vector to its reference
index k-2, points to frame t-k as well. Where frame t-1 had fewer references,
its flag for that index is clear and the predictor is ``k x v1``.

v1 is lost for a block when the block's own decimated band lines or its own
fine search window (section 9.2) contain a sample of a failed burst. A failed
read in an earlier block, which excludes reference 1 from the rest of the
frame, does not make v1 lost. For a block whose v1 is lost, composition uses
a substitute in place of v1, the first of the following that exists:

1. The v1 of the nearest block to its left in the same row whose v1 was not
   lost.
2. ``4 x c``, the block's fine-search centre in quarter pixels, when the
   block's band lines did not fail.
3. Zero.

The substitute is clamped per component to ``[-4R, 4R]`` and then takes the
place of v1 in the rules above, the field lookup included. The field entry of
such a block has valid flag 0 clear. A field row of frame t-1 that failed
(section 9.2) gives an entry whose flags are all taken as clear, so the
predictors of that block are ``k x v1``.

8.3 Block statistics
--------------------

The block mean is ``m = (S + B^2 / 2) >> log2(B^2)``, where S is the sum of
the block's B x B edge-replicated pixels. The deviation sum is
``DEV = sum |p(x, y) - m|`` over the same pixels.

8.4 Confidence and scene cut
----------------------------

Reference k is available for a block of frame t when k is at most the
frame's reference count and no block of the frame up to this one, in block
order, used data of a failed read for it (section 9.2). An available
reference is excluded by the SAD test when
``16 x SAD_(k-1) > EXCL_MULT x DEV``. It is also excluded, for k = 2 to 4,
when frame t-1 was declared a scene cut. A reference is kept when it is
available and not excluded.

At the last block of frame t, with N_avail the number of its blocks in which
reference 1 was available and N_excl the number of those in which the SAD
test excluded it, frame t is a scene cut when
``256 x N_excl > CUT_FRACTION x N_avail``. SCENE_CUT is then set.

8.5 Warp
--------

For a kept reference with vector (vx, vy) and a current pixel (x, y), let
``ix = x + (vx >> 2)``, ``iy = y + (vy >> 2)`` (arithmetic shift, so the
floor), ``fx = vx & 3`` and ``fy = vy & 3``. With A, B, C and D the reference
samples at (ix, iy), (ix+1, iy), (ix, iy+1) and (ix+1, iy+1), the candidate
is

``((4-fx)(4-fy)A + fx(4-fy)B + (4-fx)fy C + fx fy D + 8) >> 4``.

The candidate is invalid for that pixel when any sample with a non-zero weight
lies outside the frame.

8.6 Median, mean and blend
--------------------------

The candidates of a pixel are the current pixel, which is always valid, and
the valid candidates of its kept references, 1 to 5 values in all. With the n
values sorted ascending as s[0] to s[n-1], the median is ``s[(n-1)/2]`` for
odd n and ``(s[n/2-1] + s[n/2] + 1) >> 1`` for even n.

When the K of the pixel's frame (FORMAT.ANGLES) is 2 or more, the candidates
are combined by their mean instead, and the median is not used. With S the
sum of the n candidates, the mean is ``floor((2S + n) / 2n)``, the quotient
rounded half up. It is formed as ``(2S + n) x R >> 22`` with R the reciprocal
``ceil(2^22 / 2n)`` (2,097,152, 1,048,576, 699,051, 524,288 and 419,431 for n
from 1 to 5), which equals the quotient for every S from 0 to 5 x 65,535.
Each pixel takes its mode from its own frame, so frames of both modes can be
in the pipeline at once. The output pixel is

``(WEIGHT x m + (256 - WEIGHT) x p + 128) >> 8``,

with m the median or the mean.

8.7 Statistics
--------------

Each frame fills one bank of statistics. The bank of the last finished frame
is readable in the STATS window while the next frame fills the other. The
banks swap, and STATS_READY is set, once every block of a frame has been
counted. For frame t the swap comes after the last pixel of frame t has been
accepted, before the first pixel of frame t+1 is sent and at most 64 cycles
after the last pixel of frame t is sent, so it does not wait for frame t+1.
There is exactly one swap per frame. From that swap until the next one the
window holds frame t, whose number is in word 69. Before the first swap after
reset every word reads zero. A read is never split across a swap, so every
word of the window belongs to one frame. The table below gives the window,
one 32-bit word per entry.

========= ========================================================
Word      Content
========= ========================================================
0 to 63   Histogram bins of SAD_0, one per bin
64 to 67  Exclusion count of reference index 0 to 3
68        Mean v1, x in bits 15:0, y in bits 31:16, signed quarter pixels
69        Bit 0 scene cut, bits 31:16 frame number
70        Blocks counted in the histogram and the mean
71        Bits 2:0 steering index, bits 6:4 ANGLES of the frame, zero
          when ANGLES is 1
72 to 255 Zero
========= ========================================================

A block in which reference 1 is available (section 8.4) and SAD_0 computed
falls in bin ``min(63, (SAD_0 >> log2(B^2)) >> (D - 8))``, D being the depth
in bits. An exclusion count is the number of blocks in which the reference
was available and not kept. The mean is the sum of v1 over the counted blocks
divided by their number, rounded toward zero, or zero when no block counted.

8.8 Spatial filter
------------------

When the frame's spatial ENABLE is set, every output pixel of section 8.6 is
smoothed once more, along edges and across uniform regions. Let q be the
frame of section 8.6 outputs, W x H pixels. For the output pixel (x, y), the
window holds ``q(clamp(x + i, 0, W-1), clamp(y + j, 0, H-1))`` for i and j from
-2 to 2, so samples past an edge repeat the edge sample. Below, q(u, v) always
means that clamped sample.

Four directions d = (dx, dy) are evaluated, in this order: horizontal (1, 0),
rising diagonal (1, -1), vertical (0, 1) and falling diagonal (1, 1). Along
direction d the five samples are ``s_d[n] = q(x + n dx, y + n dy)`` for n from
-2 to 2. The table below gives the quantities of the filter, all computed in
integers.

=================== ===========================================================
Quantity            Definition
=================== ===========================================================
Activity a_d        ``sum over n = -2..1 of |s_d[n+1] - s_d[n]|``, 18 bits
Directional mean    ``m_d = (s_d[-2] + 2 s_d[-1] + 2 s_d[0] + 2 s_d[1] + s_d[2]
                    + 4) >> 3``
Isotropic mean      ``m_i = (sum over i, j of b_i b_j q(x+i, y+j) + 128) >> 8``
                    with ``b = (1, 4, 6, 4, 1)`` for offsets -2 to 2
Direction d*        The d with the least a_d, and among equal activities the
                    first in the order above
Contrast c          ``max a_d - min a_d``, 18 bits
Excess e            ``min(4096, max(0, c - THRESHOLD))``
Edge weight k       ``min(256, (e x GAIN) >> 4)``
Shaped value a      ``m_i + floor(((m_d* - m_i) x k + 128) / 256)``
Output o            ``q(x, y) + floor(((a - q(x, y)) x STRENGTH + 128) / 256)``
=================== ===========================================================

The divisions by 256 are floors of signed values, which is an arithmetic
shift right by 8. Saturating the excess at 4,096 changes no result, because k
already saturates at 256 there for every non-zero GAIN. The output lies
between the least and the greatest sample of the window, so it needs no
clipping to the depth. With STRENGTH 0 the output is q(x, y). In a uniform
region the contrast stays under the threshold, k is 0, and the output moves
toward the isotropic mean. Across an edge k rises to 256 and the directional
mean along the edge takes over.

Each frame is filtered with its own ENABLE, STRENGTH, THRESHOLD and GAIN.
With ENABLE clear the output pixels and their timing at the port are those
of section 8.6 without the filter. The filter holds two lines and a few
pipeline stages, and completes the last two lines of a frame on its own,
without waiting for the next frame. When a frame has the same ENABLE and
WIDTH as the frame before it, its first pixels enter the filter while the
earlier frame's last lines are still being completed, and the boundary costs
no cycle at either port. A frame whose ENABLE or WIDTH differs from that of
the frame before it enters the filter only once the earlier frame's last
pixel has been sent.

8.9 Level compensation
----------------------

With K >= 2, K being the frame's ANGLES, the searches of section 8.2 compare
level-compensated samples. Each sample difference is reduced by an offset,
the rounded difference between the mean of the reference samples and the mean
of the current samples compared with them, so a shadow or an echo that shifts
the level of a block does not draw the search. The warp, the median and the
mean use raw samples. With K = 1 every offset is zero and every SAD is the SAD
of section 8.2.

Below, ``>>>`` is an arithmetic shift of a signed value, so
``(a + n/2) >>> log2(n)`` is ``floor((a + n/2) / n)``, rounded half up.

Coarse search. Each candidate (cx, cy) has its own offset. With Sc the sum of
the N current support samples and Sr the sum of the N reference samples that
the candidate pairs with them, clamped as in section 8.2 and N the support's
sample count, the offset and the decimated SAD are

``off_d = (Sr - Sc + N/2) >>> log2(N)``

``SAD_d = sum of |r_d - p_d - off_d|`` over the support,

with p_d a current support sample and r_d its paired reference sample. This
SAD_d is the SAD_d of the penalised cost and also the plain SAD S(cx, cy) of
the sub-sample offset.

Fine search and composition. Each block has one offset per searched
reference, fixed before its search:

``off = (Sw - Sb + B^2/2) >>> log2(B^2)``

Sb is the sum S of section 8.3, over the block's B x B edge-replicated pixels.
Sw is the sum of the whole-pixel reference samples
``r(clamp(bx x B + hx + i, 0, W-1), clamp(by x B + hy + j, 0, H-1))`` for i
and j from 0 to B-1, taken from the frame being searched without
interpolation. (hx, hy) is the whole-pixel position of the search, given per
search in the table below, which also places the B x B samples inside the
search window of section 9.2. c is the fine-search centre in full pixels and
p the clamped composer predictor in quarter pixels, both of section 8.2, and
each rule applies per component.

================= ========= ======================== ===========================
Search            Frame     Position (hx, hy)        First window line and
                                                     column of the samples
================= ========= ======================== ===========================
Fine              t-1       ``c``                    3 (window from ``c - 3``)
Composer, k       t-k       ``floor((p + 1) / 4)``   ``hx - floor((p - 1) / 4)``,
                                                     1 when ``p mod 4`` is 0 or
                                                     3, and 0 otherwise
================= ========= ======================== ===========================

The composer's position is p / 4 rounded to the nearest whole pixel with ties
downward. The SAD of a candidate vector v of these searches is

``SAD = min(2^24 - 1, sum of |r(x + vx/4, y + vy/4) - p(x, y) - off|)``

over the B x B block pixels, with r the clamped, interpolated reference sample
and p the edge-replicated current pixel of section 8.2. Candidates are
compared by this saturated SAD with the order of section 8.2. It is SAD_0 of
the fine search and SAD_(k-1) of the refinement for reference k, and so the
SAD of the confidence test (section 8.4) and of the histogram (section 8.7).

The table below gives the width and range of each quantity at depth D, with
``M = 2^D - 1``.

============================ ====================== ===========================
Quantity                     Width                  Range
============================ ====================== ===========================
Sc, Sr                       21 bits, unsigned      0 to N x M
Sb, Sw                       24 bits, unsigned      0 to B^2 x M
off_d, off                   17 bits, signed        -M to M
``r - p - off``              18 bits, signed        -2M to 2M
``|r - p - off|``            17 bits, unsigned      0 to 2M
SAD_d                        22 bits, unsigned      0 to 2N x M
SAD of fine and composer     24 bits, unsigned      0 to 2^24 - 1, saturated
============================ ====================== ===========================

The ranges are bounds. The saturation can act only for 16x16 blocks at
16-bit depth, where the bound of 2M a sample allows a sum above 2^24 - 1.
Every other case stays under 2^24 - 1, and so does every SAD with K = 1.

9 Errors and Special Cases
==========================

9.1 Malformed frames
--------------------

Lines are counted from the start of frame, and pixels within a line. The
table below gives each case and its outcome. A filled pixel is zero.

============================== ===============================================
Case                           Outcome
============================== ===============================================
Line shorter than width        TLAST ends the line, the rest is filled
Line longer than width         Pixels past width are dropped up to TLAST
TUSER before the last line     The current line and the missing lines are
                               filled, then the beat starts a new frame
Lines after the last line      Dropped up to the next TUSER
============================== ===============================================

A frame in which any of these happens is malformed. LENGTH_ERR is set, the
frame is output at the configured size, it does not enter the history list,
and the list is flushed at the next start of frame. A TUSER beat inside a line
is the second case of the table only if the line is already complete.

9.2 Memory errors
-----------------

A read burst that fails sets READ_ERR and records in it the frame and the
reference index the burst was read for, the slot read and the response. The
record is carried with the burst, so it holds even when the error arrives
after the frame has left the block. RESP is the response of the burst's first
failing beat. The burst's data is consumed as usual and marked failed. A block
uses data of a failed read for reference k (section 8.4) when its warp source
or a search window charged to index k-1 contains a sample of a failed burst.
Which burst fails is decided by address, so the outcome does not depend on
DRAM timing.

The warp source of a block is every sample with a non-zero weight (section
8.5) that lies inside the frame, for every block pixel that lies inside the
frame. The search windows of a block are fixed rectangles of reference
samples, each clamped into the frame per coordinate, and do not depend on
which candidates are evaluated. The table below gives them, relative to the
block origin (bx x B, by x B), per axis, with c the fine-search centre in
full pixels and p the clamped composer predictor in quarter pixels
(section 8.2).

================== ========= ==================================================
Window             Charged   Samples per axis, inclusive
                   to index
================== ========= ==================================================
Decimated band     0         Every decimated line from ``s_0 - C`` to
                             ``s_3 + C`` (the coarse support's first and last
                             line, clamped), each line whole
Fine search        0         ``c - 3`` to ``c + B + 2``
Field band         0         The whole block row of frame t-1's field that
                             holds entry (ex, ey)
Composer, index k  k         ``floor((p - 1) / 4)`` to ``floor((p + 1) / 4) + B``
================== ========= ==================================================

A decimated line or a block row of field entries is read as whole lines, so a
failed burst anywhere in one fails the whole line for every block that uses
it. Every decimated line and every block row of field entries is read by
requests of its own, so no burst holds samples of two of them, apart from the
half beat that two field rows share. A line or field row at or below ``fail_row`` of a failed slot is failed
likewise (section 6.5).

The data of a failed burst is undefined. Results that can depend on it are
never used. A lost v1 is replaced in composition (section 8.2). Reference 1
failed for a block means its SAD does not count (section 8.4), and its field
vector, whose valid flag is clear, is undefined. The field vector of every
reference whose valid flag is clear is undefined, and a test compares only
vectors whose flag is set.

A write burst that fails sets WRITE_ERR, records the frame, slot and
response, and marks the slot failed (section 6.5). No error stops the block,
and nothing is retried.

9.3 Orders that are free and orders that are fixed
--------------------------------------------------

The table below gives the outcome wherever two requests can meet on one
resource.

====================================== ========================================
Requests that meet                     Outcome
====================================== ========================================
Live-set write in the commit cycle     Not part of the commit
COMMIT write while a commit is taken   The new request stays pending
STATUS event and W1C in one cycle      The bit stays set
Reads of different IDs                 Order is free, beats may interleave
Reads of one ID                        In address order of issue
Write bursts of different IDs          Order is free
Read of a row not yet written          Waits until the row's writes are
                                       answered, so it returns the new data
Write to a slot still read             Cannot happen, the slot is not free
Line-buffer accesses of two units      Order is free, no effect on the output
Tile-cache refill and read of a tile   The read returns the refilled data
====================================== ========================================

9.4 Steering index errors
-------------------------

With ANGLES from 2 to 5, a steering index that breaks the sequence or is K or
more sets ANGLE_ERR at its start of frame and flushes the history list, as
section 6.6 gives. The steering index recorded in statistics word 71 is the
one taken from TUSER, refused or not. ANGLE_ERR is never set while ANGLES
is 1.

10 Flow Control and Performance
===============================

Input TREADY is low while the block is in reset, before an accepted commit,
while a start of frame waits or a TUSER beat is held (section 5.1), and while
the input cannot write pixels to the line buffer. A pixel, accepted or filled,
is written only while the line buffer holds a free line for it and while fewer
than ``L = 2 x B x W + 4096`` pixels written and not yet sent at the output
port are held, with B and W of the frame being received. L is the latency
target, and at full rate within the target sizes the count stays below it. The input holds up to two more
accepted beats in a register slice, and TREADY falls once the slice is full.
For well-formed frames, at most L + 2 accepted pixels are therefore not yet
sent. Output TREADY low stops the output without loss, and the block holds
input TREADY low as its buffers fill.

The table below gives the targets and how they are measured.

============== ================================= ==============================
Target         Figure                            Measurement
============== ================================= ==============================
Throughput     At most 1.25 cycles per pixel     512x512 and 2048x128 frames
                                                 back to back, both block
                                                 sizes, 200-cycle read latency,
                                                 AWREADY, WREADY and ARREADY
                                                 each high on a random 70% of
                                                 cycles, source always valid,
                                                 sink always ready; first
                                                 output pixel of a frame to
                                                 the next, after history is
                                                 full, over the pixel count
Latency        At most 2 x B x W + 4096 cycles   Last input pixel of a line to
                                                 the last output pixel of the
                                                 same line, every line, both
                                                 streams at full rate
Speckle        Standard deviation falls by at    Uniform regions, independent
               least 1.6                         speckle per frame, whole-pixel
                                                 motion, HISTORY 5, WEIGHT 256
Motion         95% of textured blocks within a   Sub-pixel shifts, blocks with
               quarter pixel                     DEV / B^2 above the test
                                                 plan's threshold
============== ================================= ==============================

With the video source and sink each ready on 70% of cycles, the stalls alone
hold the frame period at no less than 1/0.7 = 1.43 cycles per pixel, so the
throughput figure is judged with the stalls on the memory port. The same
frames are also run with 70% random video stalls, where no pixel may be lost
or duplicated, and their period is reported.
