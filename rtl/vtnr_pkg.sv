// =============================================================================
// vtnr_pkg.sv : shared parameters, types and records
// =============================================================================

package vtnr_pkg;

  // ===========================================================================
  // Frame limits
  // ===========================================================================

`ifdef VTNR_MAX_WIDTH
  localparam int unsigned MAX_WIDTH = `VTNR_MAX_WIDTH;
`else
  localparam int unsigned MAX_WIDTH = 4096;
`endif
`ifdef VTNR_MAX_HEIGHT
  localparam int unsigned MAX_HEIGHT = `VTNR_MAX_HEIGHT;
`else
  localparam int unsigned MAX_HEIGHT = 4096;
`endif

  localparam int unsigned MIN_SIZE = 64;
  localparam int unsigned DIM_W = 13;  // 0 to 8191, holds 4096
  localparam int unsigned PIXEL_W = 16;
  localparam int unsigned STRIP_PIXELS = 16;
  localparam int unsigned WORD_W = STRIP_PIXELS * PIXEL_W;  // 256
  localparam int unsigned MAX_BLOCK = 16;
  localparam int unsigned MAX_STRIPS = MAX_WIDTH / STRIP_PIXELS;

  // block columns and rows at 8x8, the larger count
  localparam int unsigned BX_W = $clog2(MAX_WIDTH / 8) + 1;
  localparam int unsigned BY_W = $clog2(MAX_HEIGHT / 8) + 1;
  localparam int unsigned STRIP_W = $clog2(MAX_STRIPS) + 1;

  // signed pixel positions, reaching past either edge of the frame
  localparam int unsigned POS_W = DIM_W + 2;

  typedef logic signed [POS_W-1:0] pos_t;

  // ===========================================================================
  // Frame storage
  // ===========================================================================

  localparam int unsigned NUM_SLOTS = 6;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned NUM_REFS = 4;
  localparam int unsigned REF_W = 2;
  localparam int unsigned NUM_CTX = 4;
  localparam int unsigned CTX_W = 2;
  localparam int unsigned FRAME_W = 16;

  localparam int unsigned ADDR_W = 40;
  localparam int unsigned PAGE_BITS = 12;  // 4 KB
  localparam int unsigned PAGE_W = ADDR_W - PAGE_BITS;  // base address in pages
  localparam int unsigned BEAT_BYTES = WORD_W / 8;  // 32
  localparam int unsigned FIELD_BYTES = 16;  // one field entry

  // offsets and sizes inside a slot, in pages
  localparam int unsigned OFFSET_W = 16;

  // decimated copy
  localparam int unsigned DEC_FACTOR = 4;
  localparam int unsigned DEC_W = $clog2(MAX_WIDTH / DEC_FACTOR) + 1;
  localparam int unsigned DEC_BEAT_W = $clog2(MAX_WIDTH / DEC_FACTOR / STRIP_PIXELS) + 1;

  // ===========================================================================
  // Line buffer
  // ===========================================================================

  localparam int unsigned LB_LINES = 3 * MAX_BLOCK;  // 48
  localparam int unsigned LB_LINE_W = 6;
  localparam int unsigned LB_WORDS = MAX_WIDTH / STRIP_PIXELS;  // words per line
  localparam int unsigned LB_WORD_W = $clog2(LB_WORDS);
  localparam int unsigned LB_DEPTH = LB_LINES * LB_WORDS;
  localparam int unsigned LB_ADDR_W = $clog2(LB_DEPTH);
  localparam int unsigned LB_RD_LATENCY = 2;

  localparam int unsigned LB_PORTS = 7;
  localparam int unsigned LB_IN_WR = 0;  // input stage line writes
  localparam int unsigned LB_WO_RD = 1;  // history write-out
  localparam int unsigned LB_FINE_RD = 2;  // fine estimator current block
  localparam int unsigned LB_COMP_RD = 3;  // composer current block
  localparam int unsigned LB_WARP_RD = 4;  // warp current pixels
  localparam int unsigned LB_WB_WR = 5;  // filtered write-back
  localparam int unsigned LB_EMIT_RD = 6;  // raster emitter

  localparam int unsigned ROWSEQ_W = 8;  // block-row sequence number
  localparam int unsigned LINESEQ_W = 16;  // line sequence number

  // Current decimated rows are kept in a ring of 16 groups of four lines,
  // placed by line sequence number, so a block row's first group is
  // lineseq[5:2] and at 8x8 the row above sits in the two groups before it.
  localparam int unsigned DEC_GROUPS = 16;
  localparam int unsigned DEC_GROUP_W = $clog2(DEC_GROUPS);

  // ===========================================================================
  // Motion
  // ===========================================================================

  localparam int unsigned VEC_W = 8;  // signed quarter pixels
  localparam int unsigned RANGE_W = 5;  // 4 to 16 full pixels
  localparam int unsigned SUM_W = 24;  // 16x16 sum of 16-bit samples
  localparam int unsigned SAD_W = 24;
  localparam int unsigned MIN_RANGE = 4;
  localparam int unsigned MAX_RANGE = 16;
  localparam int unsigned COARSE_W = 3;  // signed decimated pixels, -4 to 4
  localparam int unsigned MAX_COARSE = 4;  // ceil(MAX_RANGE / 4)
  localparam int unsigned PENALTY_W = 8;
  localparam logic [PENALTY_W-1:0] PENALTY_RESET = PENALTY_W'(8);
  localparam int unsigned LEVEL_W = PIXEL_W + 1;  // signed block level offset

  // absolute-difference arrays of the fine estimator and the composer
  localparam int unsigned SAD_UNITS = 64;
  localparam int unsigned SAD_LATENCY = 5;  // last slice in to cost out

  // search windows, in pixels per side
  localparam int unsigned FINE_MARGIN_LO = 3;  // columns and lines left of and above the centre
  localparam int unsigned FINE_MARGIN_HI = 2;  // past the block's last column and line
  localparam int unsigned FINE_WINDOW = MAX_BLOCK + FINE_MARGIN_LO + FINE_MARGIN_HI + 1;  // 22
  localparam int unsigned COMP_WINDOW = MAX_BLOCK + 2;  // 18

  // bands of the reference frame t-1
  localparam int unsigned DEC_BAND_ROWS = 16;  // decimated lines
  localparam int unsigned FIELD_BAND_ROWS = 8;  // block rows of field entries
  localparam int unsigned FIELD_BAND_W = 64;  // vectors to indexes 0 to 2 and their flags

  // ===========================================================================
  // Tile cache
  // ===========================================================================

  localparam int unsigned TILE_LINES = 8;
  localparam int unsigned SEG_PIXELS = 17;  // pixels returned by one window read
  localparam int unsigned CACHE_RD_LATENCY_MAX = 8;

  localparam int unsigned CACHE_TILES = 128;  // tile slots per reference
  localparam int unsigned CACHE_BANKS = 2;  // by strip parity
  localparam int unsigned WIN_STRIPS = 3;  // strips one window can span
  localparam int unsigned WIN_ROWS = 4;  // tile rows one window can span
  localparam int unsigned NUM_HANDLES = 32;  // window table entries per reference
  localparam int unsigned HANDLE_W = $clog2(NUM_HANDLES);
  localparam int unsigned REFILL_DEPTH = 16;  // refills queued or in flight per reference

  typedef logic [HANDLE_W-1:0] handle_t;

  // ===========================================================================
  // AXI4 manager
  // ===========================================================================

  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_DATA_W = WORD_W;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned MAX_RD_OUTSTANDING = 32;
  localparam int unsigned MAX_WR_OUTSTANDING = 16;
  localparam int unsigned MAX_BURST_BEATS = 16;
  localparam int unsigned REQ_BEATS_W = 9;  // 1 to 256 beats a request

  localparam int unsigned NUM_RD = 6;
  localparam int unsigned RD_REF0 = 0;  // reference caches use IDs 0 to 3
  localparam int unsigned RD_DEC = 4;  // decimated band
  localparam int unsigned RD_FIELD = 5;  // field band

  localparam int unsigned NUM_WR = 3;
  localparam int unsigned WR_STRIP = 0;  // frame strips
  localparam int unsigned WR_DEC = 1;  // decimated lines
  localparam int unsigned WR_FIELD = 2;  // field entries

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ===========================================================================
  // APB4 and interrupt
  // ===========================================================================

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam int unsigned NUM_EVENTS = 8;
  localparam int unsigned EV_FRAME_DONE = 0;
  localparam int unsigned EV_SCENE_CUT = 1;
  localparam int unsigned EV_LENGTH_ERR = 2;
  localparam int unsigned EV_READ_ERR = 3;
  localparam int unsigned EV_WRITE_ERR = 4;
  localparam int unsigned EV_CONFIG_ERR = 5;
  localparam int unsigned EV_STATS_READY = 6;
  localparam int unsigned EV_ANGLE_ERR = 7;

  // steered-angle compounding
  localparam int unsigned TUSER_IN_W = 4;  // start of frame and steering index
  localparam int unsigned STEER_W = 3;
  localparam int unsigned ANGLES_W = 3;
  localparam int unsigned MAX_ANGLES = 5;
  localparam int unsigned MEAN_SUM_W = PIXEL_W + 3;  // five samples

  localparam logic [31:0] BLOCK_ID = 32'h5654_4E52;  // "VTNR"
  localparam logic [31:0] BLOCK_VERSION = 32'h0001_0100;

  // ===========================================================================
  // Spatial filter
  // ===========================================================================

  localparam int unsigned SP_THRESHOLD_W = 16;
  localparam int unsigned SP_GAIN_W = 8;
  localparam int unsigned SP_STORE_LINES = 4;  // previous output lines held
  localparam int unsigned SP_TAPS = 5;  // window rows and columns
  localparam int unsigned SP_ACT_W = 18;  // activities and contrast
  localparam int unsigned SP_EXCESS_MAX = 4096;  // c - threshold saturates here
  localparam int unsigned SP_WEIGHT_ONE = 256;  // edge weight and strength at unity

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef enum logic [1:0] {
    DEPTH_8  = 2'd0,
    DEPTH_10 = 2'd1,
    DEPTH_12 = 2'd2,
    DEPTH_16 = 2'd3
  } depth_e;

  typedef logic signed [VEC_W-1:0] vec_comp_t;

  // x in the low byte, as stored in a field entry
  typedef struct packed {
    vec_comp_t y;
    vec_comp_t x;
  } vec_t;

  // one committed register set
  typedef struct packed {
    logic [DIM_W-1:0]                 width;
    logic [DIM_W-1:0]                 height;
    depth_e                           depth;
    logic                             block16;       // 1: 16x16, 0: 8x8
    logic [RANGE_W-1:0]               search_range;
    logic [2:0]                       hist_depth;    // 1 to 5
    logic [7:0]                       excl_mult;     // unsigned, 4 fraction bits
    logic [7:0]                       cut_fraction;  // over 256
    logic [PENALTY_W-1:0]             penalty;
    logic [8:0]                       weight;        // 0 to 256
    logic                             sp_enable;     // spatial filter on
    logic [8:0]                       sp_strength;   // 0 to 256
    logic [SP_THRESHOLD_W-1:0]        sp_threshold;  // sample units
    logic [SP_GAIN_W-1:0]             sp_gain;       // unsigned, 4 fraction bits
    logic [ANGLES_W-1:0]              angles;        // K, 1 to 5
    logic [NUM_SLOTS-1:0][PAGE_W-1:0] slot_base;
  } cfg_t;

  // geometry derived from one register set
  typedef struct packed {
    logic [BX_W-1:0]       blocks_x;        // ceil(width / B)
    logic [BY_W-1:0]       blocks_y;        // ceil(height / B)
    logic [STRIP_W-1:0]    strips;          // ceil(width / 16)
    logic [DIM_W-1:0]      height_pad;      // height rounded up to 16
    logic [DEC_W-1:0]      dec_width;       // ceil(width / 4)
    logic [DEC_W-1:0]      dec_height;      // ceil(height / 4)
    logic [DEC_BEAT_W-1:0] dec_stride;      // beats per decimated line
    logic [OFFSET_W-1:0]   dec_offset;      // pages from slot base
    logic [OFFSET_W-1:0]   field_offset;    // pages from slot base
    logic [OFFSET_W-1:0]   slot_pages;      // pages one slot needs
    logic [31:0]           inflight_limit;  // pixels accepted and not sent at the port
  } geom_t;

  // ===========================================================================
  // Per-frame context
  // ===========================================================================

  typedef struct packed {
    logic                            valid;
    logic [FRAME_W-1:0]              frame;      // frame sequence number
    logic [STEER_W-1:0]              steer;      // steering index from TUSER
    cfg_t                            cfg;
    geom_t                           geom;
    logic [SLOT_W-1:0]               slot;       // slot this frame is written to
    logic [2:0]                      num_refs;   // 0 to 4
    logic [NUM_REFS-1:0]             ref_avail;  // position k holds frame t-1-k
    logic [NUM_REFS-1:0][SLOT_W-1:0] ref_slot;
  } ctx_t;

  // commit state of one slot, in block rows of its own frame
  typedef struct packed {
    logic [BY_W-1:0] pix_rows;
    logic [BY_W-1:0] dec_rows;
    logic [BY_W-1:0] field_rows;
    logic            failed;      // a write to the slot returned an error
    logic [BY_W-1:0] fail_row;    // lowest block row with a failed write
  } slot_commit_t;

  // ===========================================================================
  // Block pipeline
  // ===========================================================================

  // one block row held in the line buffer
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [BY_W-1:0]        by;
    logic [ROWSEQ_W-1:0]    rowseq;
    logic [LB_LINE_W-1:0]   lb_line;     // line-buffer line of the row's first line
    logic [DEC_GROUP_W-1:0] dec_group;   // current decimated ring group of the row's first line
    logic                   frame_last;  // last block row of the frame
  } row_t;

  // block descriptor
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [ROWSEQ_W-1:0] rowseq;
    logic [LB_LINE_W-1:0] lb_line;
    logic [DEC_GROUP_W-1:0] dec_group;
    logic [BX_W-1:0] bx;
    logic [BY_W-1:0] by;
    logic row_last;
    logic frame_last;
    logic [SUM_W-1:0] block_sum;  // edge-replicated full block
    logic [SAD_W-1:0] dev_sum;  // sum of |pixel - mean|
    logic dev_valid;
    vec_t coarse;  // decimated pixels
    vec_t centre;  // fine-search centre, full pixels, clamped to the search range
    logic [NUM_REFS-1:0] vec_valid;
    logic [NUM_REFS-1:0] sad_valid;
    vec_t [NUM_REFS-1:0] vec;  // quarter pixels
    logic [NUM_REFS-1:0][SAD_W-1:0] sad;
    logic [NUM_REFS-1:0] failed;  // excluded by a failed search read, sticky in the frame
    logic [NUM_REFS-1:0] keep;  // set by the confidence unit
    logic coarse_lost;  // the block's own band lines read a failed burst
    logic v1_lost;  // coarse_lost, or the block's own fine window read one
    logic [NUM_REFS-1:0] posted;  // a window of the reference is held in its cache
    handle_t [NUM_REFS-1:0] handle;  // window table entry of each posted window
  } desc_t;

  // two horizontally adjacent pixels and their candidates
  localparam int unsigned LANES = 2;

  typedef struct packed {
    logic [CTX_W-1:0]                            ctx;
    logic [ROWSEQ_W-1:0]                         rowseq;
    logic [LB_LINE_W-1:0]                        line;        // line-buffer line
    logic [LB_LINE_W-1:0]                        row_line;    // first line of the block row
    logic [BX_W-1:0]                             bx;
    logic [BY_W-1:0]                             by;
    logic [2:0]                                  pair;        // pixel pair in the block line
    logic                                        line_last;   // last pair of the block line
    logic                                        block_last;  // last pair of the block
    logic                                        row_last;    // block is the last of its row
    logic                                        frame_last;  // block is the last of the frame
    logic [LANES-1:0][PIXEL_W-1:0]               cur;
    logic [LANES-1:0][NUM_REFS-1:0][PIXEL_W-1:0] cand;
    logic [LANES-1:0][NUM_REFS-1:0]              cand_valid;
  } pix_beat_t;

  // one pixel of the raster stream between the emitter and the spatial filter
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic               sof;   // pixel (0, 0) of the frame
    logic               eol;   // last pixel of a line
    logic               eof;   // last pixel of the frame
    logic [PIXEL_W-1:0] data;
  } px_t;

  // field entry as stored in DRAM, 16 bytes
  typedef struct packed {
    logic [59:0]         reserved;
    logic [NUM_REFS-1:0] valid;
    vec_t [NUM_REFS-1:0] vec;       // vec[0] at bytes 0 and 1
  } field_entry_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [BX_W-1:0]  bx;
    logic [BY_W-1:0]  by;
    logic             row_last;
    logic             frame_last;
    field_entry_t     entry;
  } field_item_t;

  // outcome of one block at the warp's load stage, in block order
  typedef struct packed {
    logic [CTX_W-1:0]    ctx;
    logic [BX_W-1:0]     bx;
    logic [BY_W-1:0]     by;
    logic                frame_last;
    logic [NUM_REFS-1:0] failed;      // excluded by a failed read
    logic [NUM_REFS-1:0] keep;        // as set by the confidence unit
    logic                sad_valid;   // SAD_0 computed
    logic [SAD_W-1:0]    sad;         // SAD_0
    vec_t                vec;         // v1
  } block_rec_t;

  // one beat of a current decimated line, 16 samples, from the input stage
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [DEC_GROUP_W-1:0] group;  // ring group, lineseq[5:2] of the line's first line
    logic [DEC_BEAT_W-1:0]  beat;   // beat within the decimated line
    logic                   last;   // last beat of the decimated line
    logic [WORD_W-1:0]      data;   // sample 16 x beat + i in bits 16i+15:16i
  } dec_beat_t;

  // field entry as held in the field band
  typedef struct packed {
    logic [12:0] reserved;
    logic [2:0]  valid;     // indexes 0 to 2
    vec_t [2:0]  vec;
  } band_entry_t;

  // ===========================================================================
  // Line buffer requests
  // ===========================================================================

  typedef struct packed {
    logic                 write;
    logic [LB_LINE_W-1:0] line;
    logic [LB_WORD_W-1:0] word;
    logic [WORD_W-1:0]    wdata;
  } lb_req_t;

  // write-out progress: every strip below strips_read of row rowseq, and every
  // earlier row, has been read
  typedef struct packed {
    logic [ROWSEQ_W-1:0] rowseq;
    logic [STRIP_W-1:0]  strips_read;
  } wo_progress_t;

  // write-back progress: every word below words_written of row rowseq, and
  // every word of earlier rows, has been written back
  typedef struct packed {
    logic [ROWSEQ_W-1:0] rowseq;
    logic [STRIP_W-1:0]  words_written;
  } wb_progress_t;

  // ===========================================================================
  // Tile cache
  // ===========================================================================

  // window post: a rectangle of the reference frame, clamped into the frame
  // by the cache, answered with a handle
  typedef struct packed {
    logic [CTX_W-1:0]        ctx;
    logic signed [DIM_W+1:0] x0;
    logic signed [DIM_W+1:0] y0;
    logic [5:0]              width;   // pixels, up to 48
    logic [5:0]              height;  // lines, up to 48
  } cache_post_t;

  // one window line: SEG_PIXELS pixels from (x, y), clamped into the frame,
  // read through the handle of a posted window
  typedef struct packed {
    handle_t                 handle;
    logic [CTX_W-1:0]        ctx;
    logic signed [DIM_W+1:0] x;
    logic signed [DIM_W+1:0] y;
  } cache_req_t;

  typedef struct packed {
    logic [SEG_PIXELS-1:0][PIXEL_W-1:0] pixels;        // pixels[0] at x
    logic [SEG_PIXELS-1:0]              outside;       // that column lies outside the frame
    logic                               line_outside;  // y lies outside the frame
    logic [SEG_PIXELS-1:0]              poison;        // that pixel's tile read failed
  } cache_rsp_t;

  // ===========================================================================
  // DMA requests
  // ===========================================================================

  typedef struct packed {
    logic [ADDR_W-1:0]      addr;
    logic [REQ_BEATS_W-1:0] beats;  // 1 to 256
    logic [CTX_W-1:0]       ctx;
    logic [FRAME_W-1:0]     frame;  // frame the read is made for, charged on error
    logic [SLOT_W-1:0]      slot;
  } dma_rd_req_t;

  typedef struct packed {
    logic [ADDR_W-1:0]      addr;
    logic [REQ_BEATS_W-1:0] beats;
    logic [CTX_W-1:0]       ctx;
    logic [SLOT_W-1:0]      slot;
    logic [BY_W-1:0]        row;       // block row of the slot's frame
    logic                   row_last;  // last request of that row
  } dma_wr_req_t;

  // completion of one write request, in request order per requester
  typedef struct packed {
    logic [$clog2(NUM_WR)-1:0] requester;
    logic [SLOT_W-1:0]         slot;
    logic [CTX_W-1:0]          ctx;
    logic [BY_W-1:0]           row;
    logic                      row_last;
    logic                      error;
    logic [1:0]                resp;       // first failed response, when error is set
  } dma_wr_ack_t;

  typedef struct packed {
    logic [CTX_W-1:0]          ctx;
    logic [FRAME_W-1:0]        frame;
    logic [$clog2(NUM_RD)-1:0] requester;
    logic [SLOT_W-1:0]         slot;
    logic [1:0]                resp;
  } dma_rd_err_t;

  // ===========================================================================
  // Error record
  // ===========================================================================

  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [REF_W-1:0]   ref_index;
    logic [SLOT_W-1:0]  slot;
    logic [1:0]         resp;
  } err_info_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic logic [DIM_W-1:0] block_pixels(input logic block16);
    logic [DIM_W-1:0] pixels;
    pixels = block16 ? DIM_W'(16) : DIM_W'(8);
    return pixels;
  endfunction

  function automatic logic [DIM_W-1:0] clamp_pos(input pos_t value, input pos_t limit);
    logic [DIM_W-1:0] clamped;
    if (value < 0) begin
      clamped = '0;
    end else if (value > limit) begin
      clamped = DIM_W'(limit);
    end else begin
      clamped = DIM_W'(value);
    end
    return clamped;
  endfunction

  function automatic logic [PIXEL_W-1:0] depth_mask(input depth_e depth);
    logic [PIXEL_W-1:0] mask;
    case (depth)
      DEPTH_8:  mask = 16'h00FF;
      DEPTH_10: mask = 16'h03FF;
      DEPTH_12: mask = 16'h0FFF;
      default:  mask = 16'hFFFF;
    endcase
    return mask;
  endfunction

  // Slot-indexed reads go through these, padded to 2^SLOT_W entries, so an
  // index past the last slot reads zero instead of an undefined value.
  function automatic logic [PAGE_W-1:0] slot_base_of(input cfg_t cfg,
                                                     input logic [SLOT_W-1:0] slot);
    logic [2**SLOT_W-1:0][PAGE_W-1:0] bases;
    bases                = '0;
    bases[NUM_SLOTS-1:0] = cfg.slot_base;
    return bases[slot];
  endfunction

  function automatic slot_commit_t slot_commit_of(input slot_commit_t [NUM_SLOTS-1:0] commit,
                                                  input logic [SLOT_W-1:0] slot);
    slot_commit_t [2**SLOT_W-1:0] padded;
    padded                = '0;
    padded[NUM_SLOTS-1:0] = commit;
    return padded[slot];
  endfunction

  function automatic logic slot_flag_of(input logic [NUM_SLOTS-1:0] flags,
                                        input logic [SLOT_W-1:0] slot);
    logic [2**SLOT_W-1:0] padded;
    padded = (2 ** SLOT_W)'(flags);
    return padded[slot];
  endfunction

  // geometry of one register set, registered by its user before use
  function automatic geom_t geom_of(input cfg_t cfg);
    geom_t           geom;
    logic  [DIM_W:0] width_b;
    logic  [DIM_W:0] height_b;
    logic  [DIM_W:0] height_pad;
    logic  [   31:0] frame_bytes;
    logic  [   31:0] dec_bytes;
    logic  [   31:0] field_bytes;
    logic  [   31:0] frame_pages;
    logic  [   31:0] dec_pages;
    logic  [   31:0] field_pages;
    logic  [   31:0] row_pixels;

    width_b    = {1'b0, cfg.width};
    height_b   = {1'b0, cfg.height};
    height_pad = (height_b + (DIM_W + 1)'(15)) & ~(DIM_W + 1)'(15);

    if (cfg.block16) begin
      geom.blocks_x = BX_W'((width_b + (DIM_W + 1)'(15)) >> 4);
      geom.blocks_y = BY_W'((height_b + (DIM_W + 1)'(15)) >> 4);
    end else begin
      geom.blocks_x = BX_W'((width_b + (DIM_W + 1)'(7)) >> 3);
      geom.blocks_y = BY_W'((height_b + (DIM_W + 1)'(7)) >> 3);
    end

    geom.strips         = STRIP_W'((width_b + (DIM_W + 1)'(15)) >> 4);
    geom.height_pad     = DIM_W'(height_pad);
    geom.dec_width      = DEC_W'((width_b + (DIM_W + 1)'(3)) >> 2);
    geom.dec_height     = DEC_W'((height_b + (DIM_W + 1)'(3)) >> 2);
    geom.dec_stride     = DEC_BEAT_W'((32'(geom.dec_width) + 32'd15) >> 4);

    frame_bytes         = 32'(geom.strips) * 32'(height_pad) * BEAT_BYTES;
    dec_bytes           = 32'(geom.dec_height) * 32'(geom.dec_stride) * BEAT_BYTES;
    field_bytes         = 32'(geom.blocks_x) * 32'(geom.blocks_y) * FIELD_BYTES;
    frame_pages         = (frame_bytes + 32'd4095) >> PAGE_BITS;
    dec_pages           = (dec_bytes + 32'd4095) >> PAGE_BITS;
    field_pages         = (field_bytes + 32'd4095) >> PAGE_BITS;

    geom.dec_offset     = OFFSET_W'(frame_pages);
    geom.field_offset   = OFFSET_W'(frame_pages + dec_pages);
    geom.slot_pages     = OFFSET_W'(frame_pages + dec_pages + field_pages);

    // the latency target, two block rows plus 4,096
    row_pixels          = 32'(cfg.width) << (cfg.block16 ? 4 : 3);
    geom.inflight_limit = (row_pixels << 1) + 32'd4096;
    return geom;
  endfunction

endpackage
