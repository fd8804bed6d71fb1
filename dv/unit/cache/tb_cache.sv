// =============================================================================
// tb_cache.sv : random window testbench for the reference tile cache
// =============================================================================

module tb_cache;
  import vtnr_pkg::*;

  localparam int NUM_PORTS = 2 * NUM_REFS;  // estimator ports, then warp ports
  localparam int FRAMES = 20;
  localparam int STALL_LIMIT = 30000;
  localparam longint unsigned BASE_A = 40'h12_3450_0000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  ctx_t         [  NUM_CTX-1:0] ctx_table;
  slot_commit_t [NUM_SLOTS-1:0] slot_commit;

  logic         [ NUM_REFS-1:0] est_post_valid = '0;
  logic         [ NUM_REFS-1:0] est_post_ready;
  cache_post_t  [ NUM_REFS-1:0] est_post;
  logic         [ NUM_REFS-1:0] warp_post_valid = '0;
  logic         [ NUM_REFS-1:0] warp_post_ready;
  cache_post_t  [ NUM_REFS-1:0] warp_post;
  logic         [ NUM_REFS-1:0] est_req_valid = '0;
  logic         [ NUM_REFS-1:0] est_req_ready;
  cache_req_t   [ NUM_REFS-1:0] est_req;
  logic         [ NUM_REFS-1:0] est_rsp_valid;
  cache_rsp_t   [ NUM_REFS-1:0] est_rsp;
  logic         [ NUM_REFS-1:0] warp_req_valid = '0;
  logic         [ NUM_REFS-1:0] warp_req_ready;
  cache_req_t   [ NUM_REFS-1:0] warp_req;
  logic         [ NUM_REFS-1:0] warp_rsp_valid;
  cache_rsp_t   [ NUM_REFS-1:0] warp_rsp;
  logic         [ NUM_REFS-1:0] rd_req_valid;
  logic         [ NUM_REFS-1:0] rd_req_ready = '0;
  dma_rd_req_t  [ NUM_REFS-1:0] rd_req;
  logic         [ NUM_REFS-1:0] rd_valid = '0;
  logic         [   WORD_W-1:0] rd_data;
  logic                         rd_last = 1'b0;
  logic                         rd_err = 1'b0;

  vtnr_cache u_cache (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_ctx_table      (ctx_table),
      .i_slot_commit    (slot_commit),
      .i_est_post_valid (est_post_valid),
      .o_est_post_ready (est_post_ready),
      .i_est_post       (est_post),
      .i_warp_post_valid(warp_post_valid),
      .o_warp_post_ready(warp_post_ready),
      .i_warp_post      (warp_post),
      .i_est_req_valid  (est_req_valid),
      .o_est_req_ready  (est_req_ready),
      .i_est_req        (est_req),
      .o_est_rsp_valid  (est_rsp_valid),
      .o_est_rsp        (est_rsp),
      .i_warp_req_valid (warp_req_valid),
      .o_warp_req_ready (warp_req_ready),
      .i_warp_req       (warp_req),
      .o_warp_rsp_valid (warp_rsp_valid),
      .o_warp_rsp       (warp_rsp),
      .o_rd_req_valid   (rd_req_valid),
      .i_rd_req_ready   (rd_req_ready),
      .o_rd_req         (rd_req),
      .i_rd_valid       (rd_valid),
      .i_rd_data        (rd_data),
      .i_rd_last        (rd_last),
      .i_rd_err         (rd_err)
  );

  // ===========================================================================
  // Frames and memory
  // ===========================================================================

  typedef struct {
    int unsigned     width;
    int unsigned     height;
    bit              block16;
    int unsigned     depth;
    int unsigned     hist_depth;
    longint unsigned base[NUM_SLOTS];
  } setup_t;

  typedef struct {
    int              setup;
    int unsigned     slot;
    int              first;           // first frame of its history
    int              fail_row;        // -1 when every write of the frame succeeds
    int unsigned     fail_row_noise;  // fail_row field while the slot is not failed
    longint unsigned alloc_cycle;
    int              late_row;        // failure reported after the row was committed, -1 when none
    longint unsigned late_cycle;
  } frame_t;

  typedef struct {
    int              frame;
    int unsigned     ctx;
    int unsigned     ref_index;
    int              x;
    int              y;
    longint unsigned issued;
    longint unsigned accepted;
    bit              waited;
  } read_t;

  typedef struct {
    int unsigned ctx;
    int          x0;
    int          y0;
    int unsigned width;
    int unsigned height;
  } post_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     beat;
    longint unsigned ready_cycle;
    int              frame;
  } refill_t;

  string mode;
  int unsigned seed;
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;

  setup_t setups[2];
  frame_t frames[FRAMES];
  int frame_of_ctx[NUM_CTX];
  int allocated = 0;  // frames allocated so far
  int unsigned reads_per_port;
  longint unsigned slot_step = 64'h2_0000;

  logic [WORD_W-1:0] mem[longint unsigned];
  bit tile_error[int][int];  // frame, then strip * 1024 + tile

  // port queues
  read_t to_issue[NUM_PORTS][$];
  read_t to_check[NUM_PORTS][$];
  post_t posts[NUM_PORTS][$];
  refill_t refills[NUM_REFS][$];

  // writer
  int writer_frame = 0;
  int writer_row = 0;
  int writer_wait = 0;
  int unsigned writer_gap_max = 120;

  // statistics
  int unsigned reads_checked = 0;
  int unsigned reads_waited = 0;
  int unsigned reads_off_x = 0;
  int unsigned reads_off_y = 0;
  int unsigned poison_burst = 0;
  int unsigned poison_slot = 0;
  int unsigned posts_taken = 0;
  int unsigned refill_count = 0;
  int unsigned refill_err_beats = 0;
  int unsigned late_failures = 0;
  longint unsigned latency_min = 64'hFFFF_FFFF;
  longint unsigned latency_max = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR mode %s seed %0d cycle %0d: %s", mode, seed, cycle, what);
  endfunction

  // ===========================================================================
  // Geometry, written from the frame storage rules
  // ===========================================================================

  function automatic int unsigned block_size(int frame);
    return setups[frames[frame].setup].block16 ? 16 : 8;
  endfunction

  function automatic int unsigned frame_width(int frame);
    return setups[frames[frame].setup].width;
  endfunction

  function automatic int unsigned frame_height(int frame);
    return setups[frames[frame].setup].height;
  endfunction

  function automatic int unsigned height_pad(int frame);
    return (frame_height(frame) + 15) / 16 * 16;
  endfunction

  function automatic int unsigned blocks_y(int frame);
    return (frame_height(frame) + block_size(frame) - 1) / block_size(frame);
  endfunction

  function automatic longint unsigned slot_base(int frame);
    return setups[frames[frame].setup].base[frames[frame].slot];
  endfunction

  function automatic longint unsigned line_addr(int frame, int strip, int line);
    return slot_base(frame) + longint'(strip * height_pad(frame) + line) * BEAT_BYTES;
  endfunction

  function automatic logic [15:0] pixel(int frame, int x, int y);
    logic [31:0] hash;
    int unsigned depth;
    hash  = (32'(frame) * 32'h9E37_79B1) ^ (32'(x) * 32'h85EB_CA77) ^ (32'(y) * 32'hC2B2_AE3D);
    hash  = hash ^ (hash >> 15);
    hash  = hash * 32'h2C1B_3C6D;
    hash  = hash ^ (hash >> 12);
    depth = setups[frames[frame].setup].depth;
    return hash[15:0] & ((depth == 3) ? 16'hFFFF : 16'((1 << (8 + 2 * depth)) - 1));
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // block row of a tile, the unit of the commit counters and of fail_row
  function automatic int unsigned tile_row(int frame, int tile);
    return (tile * TILE_LINES) / block_size(frame);
  endfunction

  // rows that must be committed before a tile may be fetched
  function automatic int unsigned rows_needed(int frame, int tile);
    int unsigned last_line;
    last_line = tile * TILE_LINES + TILE_LINES - 1;
    if (last_line > blocks_y(frame) * block_size(frame) - 1)
      last_line = blocks_y(frame) * block_size(frame) - 1;
    return last_line / block_size(frame) + 1;
  endfunction

  // a late failure applies to reads issued after it, and either way to reads in flight then
  function automatic bit tile_poisoned(int frame, int strip, int tile, longint unsigned issued,
                                       output bit by_slot, output bit either);
    int row;
    row = int'(tile_row(frame, tile));
    either = 1'b0;
    by_slot = frames[frame].fail_row >= 0 && row >= frames[frame].fail_row;
    if (frames[frame].late_row >= 0 && row >= frames[frame].late_row) begin
      if (issued > frames[frame].late_cycle + 2) by_slot = 1'b1;
      else if (cycle >= frames[frame].late_cycle) either = 1'b1;
    end
    return by_slot || (tile_error.exists(frame) && tile_error[frame].exists(strip * 1024 + tile));
  endfunction

  // ===========================================================================
  // Setups and frames
  // ===========================================================================

  function automatic void make_setups();
    int unsigned order[NUM_SLOTS];
    for (int s = 0; s < NUM_SLOTS; s++) order[s] = s;
    order.shuffle();
    for (int i = 0; i < 2; i++) begin
      setups[i].width      = $urandom_range(64, 200);
      setups[i].height     = $urandom_range(64, 150);
      setups[i].block16    = $urandom_range(0, 1);
      setups[i].depth      = $urandom_range(0, 3);
      setups[i].hist_depth = (i == 0) ? 5 : $urandom_range(2, 5);
      // the second setup reuses the first one's slot memory in another order
      for (int s = 0; s < NUM_SLOTS; s++)
      setups[i].base[s] = BASE_A + longint'((i == 0) ? s : order[s]) * slot_step;
    end
    if (mode == "edges") begin
      setups[0].width  = 64;
      setups[0].height = 64;
      setups[1].width  = 65;
      setups[1].height = 71;
    end
    if (mode == "large") begin
      setups[0].width  = MAX_WIDTH;
      setups[0].height = $urandom_range(64, 80);
      setups[1].width  = $urandom_range(MAX_WIDTH / 2, MAX_WIDTH - 1);
      setups[1].height = $urandom_range(64, 80);
    end
  endfunction

  function automatic cfg_t cfg_of(int setup);
    cfg_t cfg;
    cfg              = '0;
    cfg.width        = DIM_W'(setups[setup].width);
    cfg.height       = DIM_W'(setups[setup].height);
    cfg.depth        = depth_e'(setups[setup].depth);
    cfg.block16      = setups[setup].block16;
    cfg.search_range = RANGE_W'(16);
    cfg.hist_depth   = 3'(setups[setup].hist_depth);
    cfg.excl_mult    = 8'd48;
    cfg.cut_fraction = 8'd128;
    cfg.weight       = 9'd256;
    for (int s = 0; s < NUM_SLOTS; s++)
    cfg.slot_base[s] = PAGE_W'(setups[setup].base[s] >> PAGE_BITS);
    return cfg;
  endfunction

  function automatic int num_refs(int frame);
    int history;
    history = frame - frames[frame].first;
    return (history < int'(setups[frames[frame].setup].hist_depth) - 1) ? history :
        int'(setups[frames[frame].setup].hist_depth) - 1;
  endfunction

  function automatic ctx_t ctx_of(int frame);
    ctx_t ctx;
    ctx          = '0;
    ctx.valid    = 1'b1;
    ctx.frame    = FRAME_W'(frame);
    ctx.cfg      = cfg_of(frames[frame].setup);
    ctx.geom     = geom_of(ctx.cfg);
    ctx.slot     = SLOT_W'(frames[frame].slot);
    ctx.num_refs = 3'(num_refs(frame));
    for (int k = 0; k < NUM_REFS; k++) begin
      ctx.ref_avail[k] = k < num_refs(frame);
      ctx.ref_slot[k]  = SLOT_W'((k < num_refs(frame)) ? frames[frame-1-k].slot : 0);
    end
    return ctx;
  endfunction

  // ===========================================================================
  // Frame writer and commit counters
  // ===========================================================================

  function automatic void write_row(int frame, int row);
    int unsigned b = block_size(frame);
    for (int line = row * int'(b); line < (row + 1) * int'(b); line++) begin
      for (int strip = 0; strip < (frame_width(frame) + 15) / 16; strip++) begin
        logic [WORD_W-1:0] word;
        for (int i = 0; i < STRIP_PIXELS; i++)
        word[i*16+:16] = pixel(
            frame,
            clamp(
                strip * 16 + i, 0, frame_width(frame) - 1
            ),
            clamp(
                line, 0, frame_height(frame) - 1)
        );
        mem[line_addr(frame, strip, line)>>5] = word;
      end
    end
  endfunction

  // the context table and commit state have this one driver
  int alloc_pending = -1;
  int late_pending_frame = -1;
  int late_pending_row = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_table   <= '0;
      slot_commit <= '0;
    end

    if (late_pending_frame >= 0) begin
      slot_commit[frames[late_pending_frame].slot].failed   <= 1'b1;
      slot_commit[frames[late_pending_frame].slot].fail_row <= BY_W'(late_pending_row);
      frames[late_pending_frame].late_row = late_pending_row;
      frames[late_pending_frame].late_cycle = cycle;
      late_pending_frame = -1;
    end

    if (alloc_pending >= 0) begin
      ctx_table[alloc_pending%NUM_CTX] <= ctx_of(alloc_pending);
      slot_commit[frames[alloc_pending].slot] <= '{
          pix_rows: '0,
          dec_rows: '0,
          field_rows: '0,
          failed: 1'b0,
          fail_row: BY_W'(frames[alloc_pending].fail_row_noise)
      };
      alloc_pending = -1;
    end

    if (rst_n && writer_frame < allocated && cycle > frames[writer_frame].alloc_cycle + 1) begin
      if (writer_wait > 0) begin
        writer_wait--;
      end else begin
        int unsigned slot;
        slot = frames[writer_frame].slot;
        write_row(writer_frame, writer_row);
        if (frames[writer_frame].fail_row == writer_row) begin
          slot_commit[slot].failed   <= 1'b1;
          slot_commit[slot].fail_row <= BY_W'(writer_row);
        end
        slot_commit[slot].pix_rows   <= BY_W'(writer_row + 1);
        slot_commit[slot].dec_rows   <= BY_W'(writer_row + 1);
        slot_commit[slot].field_rows <= BY_W'(writer_row + 1);
        writer_row++;
        writer_wait = $urandom_range(0, writer_gap_max);
        if (writer_row == int'(blocks_y(writer_frame))) begin
          writer_row = 0;
          writer_frame++;
        end
      end
    end
  end

  // ===========================================================================
  // DMA responder
  // ===========================================================================

  function automatic int unsigned committed_rows(int unsigned slot);
    return int'(slot_commit[slot].pix_rows);
  endfunction

  // which frame and tile a refill address names, -1 when none
  function automatic int locate(int unsigned requester, dma_rd_req_t request, output int strip,
                                output int tile);
    ctx_t ctx;
    int frame;
    longint unsigned offset;
    longint unsigned region_bytes;
    ctx   = ctx_table[request.ctx];
    strip = 0;
    tile  = 0;
    if (!ctx.valid || !ctx.ref_avail[requester]) begin
      fail($sformatf(
           "refill on requester %0d names ctx %0d, which has no reference %0d",
           requester,
           request.ctx,
           requester
           ));
      return -1;
    end
    if (ctx.ref_slot[requester] != request.slot)
      fail($sformatf(
           "refill on requester %0d slot %0d, ctx %0d reference is in slot %0d",
           requester,
           request.slot,
           request.ctx,
           ctx.ref_slot[requester]
           ));
    frame = frame_of_ctx[request.ctx] - 1 - int'(requester);
    if (frame < 0 || frames[frame].slot != request.slot) return -1;
    region_bytes = longint'((frame_width(frame) + 15) / 16 * height_pad(frame)) * BEAT_BYTES;
    offset       = longint'(request.addr) - slot_base(frame);
    if (longint'(request.addr) < slot_base(frame) || offset >= region_bytes) begin
      fail($sformatf(
           "refill address 0x%0h outside the frame region of slot %0d", request.addr, request.slot
           ));
      return -1;
    end
    strip = int'(offset / BEAT_BYTES) / int'(height_pad(frame));
    tile  = (int'(offset / BEAT_BYTES) % int'(height_pad(frame))) / TILE_LINES;
    if ((offset / BEAT_BYTES) % TILE_LINES != 0 || request.beats != TILE_LINES)
      fail($sformatf(
           "refill 0x%0h of %0d beats is not one aligned 8-line tile", request.addr, request.beats
           ));
    return frame;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // take refill requests
      for (int k = 0; k < NUM_REFS; k++) begin
        if (rd_req_valid[k] && rd_req_ready[k]) begin
          refill_t refill;
          int      frame;
          int      strip;
          int      tile;
          frame = locate(k, rd_req[k], strip, tile);
          if (frame >= 0 && committed_rows(frames[frame].slot) < rows_needed(frame, tile))
            fail($sformatf(
                 "refill of frame %0d slot %0d strip %0d tile %0d before its rows are committed (%0d of %0d)",
                 frame,
                 frames[frame].slot,
                 strip,
                 tile,
                 committed_rows(
                     frames[frame].slot
                 ),
                 rows_needed(
                     frame, tile
                 )
                 ));
          refill.addr        = rd_req[k].addr;
          refill.beats       = rd_req[k].beats;
          refill.beat        = 0;
          refill.ready_cycle = cycle + $urandom_range(4, 60);
          refill.frame       = frame;
          refills[k].push_back(refill);
          refill_count++;
        end
        rd_req_ready[k] <= $urandom_range(0, 99) < 70;
      end

      // one beat a cycle on the shared bus
      rd_valid <= '0;
      rd_last  <= 1'b0;
      rd_err   <= 1'b0;
      if ($urandom_range(0, 99) < 85) begin
        int candidates[$];
        candidates.delete();
        for (int k = 0; k < NUM_REFS; k++)
        if (refills[k].size() > 0 && refills[k][0].ready_cycle <= cycle) candidates.push_back(k);
        if (candidates.size() > 0) begin
          int k;
          longint unsigned addr;
          bit beat_err;
          k = candidates[$urandom_range(0, candidates.size()-1)];
          addr = refills[k][0].addr + longint'(refills[k][0].beat) * BEAT_BYTES;
          beat_err = 1'b0;
          if (refills[k][0].frame >= 0) begin
            int frame;
            int offset;
            int strip;
            int tile;
            frame  = refills[k][0].frame;
            offset = int'((addr - slot_base(frame)) / BEAT_BYTES);
            strip  = offset / int'(height_pad(frame));
            tile   = (offset % int'(height_pad(frame))) / TILE_LINES;
            // one beat of a failing tile carries the error and the others answer OKAY
            if (tile_error.exists(
                    frame
                ) && tile_error[frame].exists(
                    strip * 1024 + tile
                ) && (offset % TILE_LINES) == (strip + tile) % TILE_LINES)
              beat_err = 1'b1;
          end
          rd_valid[k] <= 1'b1;
          rd_data     <= mem.exists(addr >> 5) ? mem[addr>>5] : '0;
          rd_last     <= refills[k][0].beat == refills[k][0].beats - 1;
          rd_err      <= beat_err;
          if (beat_err) refill_err_beats++;
          refills[k][0].beat++;
          if (refills[k][0].beat == refills[k][0].beats) void'(refills[k].pop_front());
        end
      end
    end
  end

  // ===========================================================================
  // Read and post drivers
  // ===========================================================================

  int unsigned request_gap_percent = 20;

  function automatic cache_req_t pack_read(read_t read);
    cache_req_t request;
    request.ctx = CTX_W'(read.ctx);
    request.x   = (DIM_W + 2)'(read.x);
    request.y   = (DIM_W + 2)'(read.y);
    return request;
  endfunction

  function automatic cache_post_t pack_post(post_t post);
    cache_post_t packed_post;
    packed_post.ctx    = CTX_W'(post.ctx);
    packed_post.x0     = (DIM_W + 2)'(post.x0);
    packed_post.y0     = (DIM_W + 2)'(post.y0);
    packed_post.width  = 6'(post.width);
    packed_post.height = 6'(post.height);
    return packed_post;
  endfunction

  always @(posedge clk) begin
    for (int k = 0; k < NUM_REFS; k++) begin
      // acceptance time of the read last presented
      if (rst_n && est_req_valid[k] && est_req_ready[k]) to_check[k][$].accepted = cycle;
      if (rst_n && warp_req_valid[k] && warp_req_ready[k]) to_check[NUM_REFS+k][$].accepted = cycle;

      // estimator reads
      if (!est_req_valid[k] || est_req_ready[k]) begin
        est_req_valid[k] <= 1'b0;
        if (rst_n && to_issue[k].size() > 0 && $urandom_range(0, 99) >= request_gap_percent) begin
          read_t read;
          read = to_issue[k].pop_front();
          read.issued = cycle;
          est_req[k]       <= pack_read(read);
          est_req_valid[k] <= 1'b1;
          to_check[k].push_back(read);
        end
      end

      // warp reads
      if (!warp_req_valid[k] || warp_req_ready[k]) begin
        warp_req_valid[k] <= 1'b0;
        if (rst_n && to_issue[NUM_REFS+k].size() > 0 && $urandom_range(
                0, 99
            ) >= request_gap_percent) begin
          read_t read;
          read = to_issue[NUM_REFS+k].pop_front();
          read.issued = cycle;
          warp_req[k]       <= pack_read(read);
          warp_req_valid[k] <= 1'b1;
          to_check[NUM_REFS+k].push_back(read);
        end
      end

      // posts
      if (est_post_valid[k] && est_post_ready[k]) posts_taken++;
      if (!est_post_valid[k] || est_post_ready[k]) begin
        est_post_valid[k] <= 1'b0;
        if (rst_n && posts[k].size() > 0) begin
          est_post[k]       <= pack_post(posts[k].pop_front());
          est_post_valid[k] <= 1'b1;
        end
      end
      if (warp_post_valid[k] && warp_post_ready[k]) posts_taken++;
      if (!warp_post_valid[k] || warp_post_ready[k]) begin
        warp_post_valid[k] <= 1'b0;
        if (rst_n && posts[NUM_REFS+k].size() > 0) begin
          warp_post[k]       <= pack_post(posts[NUM_REFS+k].pop_front());
          warp_post_valid[k] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Response checks
  // ===========================================================================

  function automatic string port_name(int port);
    if (port < NUM_REFS) return $sformatf("est[%0d]", port);
    return $sformatf("warp[%0d]", port - NUM_REFS);
  endfunction

  function automatic void check_response(int port, cache_rsp_t rsp);
    read_t read;
    int    frame;
    int    width;
    int    height;
    int    y_in;
    bit    first_wrong = 1'b1;
    if (to_check[port].size() == 0) begin
      fail($sformatf("%s response with no read open", port_name(port)));
      return;
    end
    read   = to_check[port].pop_front();
    frame  = read.frame;
    width  = frame_width(frame);
    height = frame_height(frame);
    y_in   = clamp(read.y, 0, height - 1);
    reads_checked++;
    if (cycle - read.accepted < latency_min) latency_min = cycle - read.accepted;
    if (cycle - read.accepted > latency_max) latency_max = cycle - read.accepted;
    last_progress = cycle;

    if (rsp.line_outside !== (read.y < 0 || read.y >= height))
      fail($sformatf(
           "%s ctx %0d ref %0d (%0d, %0d): line_outside %0b",
           port_name(
               port
           ),
           read.ctx,
           read.ref_index,
           read.x,
           read.y,
           rsp.line_outside
           ));

    for (int i = 0; i < SEG_PIXELS; i++) begin
      int          x_in;
      bit          by_slot;
      bit          either;
      bit          expect_poison;
      logic [15:0] expect_pixel;
      x_in = clamp(read.x + i, 0, width - 1);
      expect_pixel = pixel(frame, x_in, y_in);
      expect_poison =
          tile_poisoned(frame, x_in / 16, y_in / TILE_LINES, read.issued, by_slot, either);
      if (either) expect_poison = rsp.poison[i];
      if (rsp.pixels[i] !== expect_pixel || rsp.outside[i] !== (read.x + i < 0 || read.x + i >= width)
          || rsp.poison[i] !== expect_poison) begin
        if (first_wrong)
          fail($sformatf(
               "%s frame %0d (%0dx%0d B%0d slot %0d) ctx %0d ref %0d read (%0d, %0d): pixel %0d at (%0d, %0d) expected %04h outside %0b poison %0b, got %04h %0b %0b",
               port_name(
                   port
               ),
               frame,
               width,
               height,
               block_size(
                   frame
               ),
               frames[frame].slot,
               read.ctx,
               read.ref_index,
               read.x,
               read.y,
               i,
               x_in,
               y_in,
               expect_pixel,
               read.x + i < 0 || read.x + i >= width,
               expect_poison,
               rsp.pixels[i],
               rsp.outside[i],
               rsp.poison[i]
               ));
        first_wrong = 1'b0;
      end
      if (expect_poison && by_slot) poison_slot++;
      else if (expect_poison) poison_burst++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int k = 0; k < NUM_REFS; k++) begin
        if (est_rsp_valid[k]) check_response(k, est_rsp[k]);
        if (warp_rsp_valid[k]) check_response(NUM_REFS + k, warp_rsp[k]);
      end
    end
  end

  // ===========================================================================
  // Read generation, windows as the warp and estimators read them
  // ===========================================================================

  function automatic void add_read(int port, int frame_reading, int ref_index, int x, int y);
    read_t read;
    int    frame;
    int    tile;
    frame = frame_reading - 1 - ref_index;
    read.frame = frame;
    read.ctx = frame_reading % NUM_CTX;
    read.ref_index = ref_index;
    read.x = x;
    read.y = y;
    read.issued = 0;
    tile = clamp(y, 0, frame_height(frame) - 1) / TILE_LINES;
    read.waited = (frame >= writer_frame) &&
        !(frame == writer_frame && writer_row >= int'(rows_needed(frame, tile)));
    if (read.waited) reads_waited++;
    if (x < 0 || x + SEG_PIXELS > frame_width(frame)) reads_off_x++;
    if (y < 0 || y >= frame_height(frame)) reads_off_y++;
    to_issue[port].push_back(read);
  endfunction

  function automatic void make_window(int port, int frame_reading, int ref_index);
    int frame;
    int width;
    int height;
    int x0;
    int y0;
    int lines;
    int columns;
    frame   = frame_reading - 1 - ref_index;
    width   = frame_width(frame);
    height  = frame_height(frame);
    lines   = $urandom_range(1, 20);
    columns = $urandom_range(1, 2);
    case ($urandom_range(
        0, 11
    ))
      0, 1: x0 = $urandom_range(0, 40) - 48;
      2, 3: x0 = width - 24 + $urandom_range(0, 40);
      4: x0 = $urandom_range(0, width + 600) - 300;
      default: x0 = $urandom_range(0, width + 8) - 16;
    endcase
    case ($urandom_range(
        0, 11
    ))
      0, 1: y0 = $urandom_range(0, 20) - 24;
      2, 3: y0 = height - 12 + $urandom_range(0, 20);
      4: y0 = $urandom_range(0, height + 400) - 200;
      default: y0 = $urandom_range(0, height + 4) - 8;
    endcase
    if ($urandom_range(0, 1)) begin
      post_t post;
      post.ctx    = frame_reading % NUM_CTX;
      post.x0     = x0;
      post.y0     = y0;
      post.width  = columns * 16 + 1;
      post.height = lines;
      posts[port].push_back(post);
    end
    if ($urandom_range(0, 4) == 0) begin
      post_t post;
      post.ctx    = frame_reading % NUM_CTX;
      post.x0     = $urandom_range(0, width + 80) - 48;
      post.y0     = $urandom_range(0, height + 60) - 40;
      post.width  = $urandom_range(1, 48);
      post.height = $urandom_range(1, 48);
      posts[port].push_back(post);
    end
    for (int line = 0; line < lines; line++)
    for (int column = 0; column < columns; column++)
    add_read(port, frame_reading, ref_index, x0 + column * 16, y0 + line);
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  function automatic void allocate(int frame, int setup);
    frames[frame].setup = setup;
    frames[frame].slot = frame % NUM_SLOTS;
    frames[frame].first    = (frame > 0 && frames[frame-1].setup == setup) ?
        frames[frame-1].first : frame;
    frames[frame].fail_row = ($urandom_range(0, 99) < 30) ? $urandom_range(0, blocks_y(frame) - 1) :
        -1;
    frames[frame].fail_row_noise = $urandom_range(0, (1 << BY_W) - 1);
    frames[frame].late_row = -1;
    frames[frame].late_cycle = 0;
    if (mode == "late_fail") frames[frame].fail_row = -1;

    // a few tiles whose refill burst fails
    for (int i = 0; i < 4; i++)
    tile_error[frame][$urandom_range(0, (frame_width(frame)-1)/16)*1024+
                      $urandom_range(0, (frame_height(frame)-1)/TILE_LINES)] = 1'b1;

    frame_of_ctx[frame%NUM_CTX] = frame;
    alloc_pending = frame;
    frames[frame].alloc_cycle = cycle;
    allocated = frame + 1;
  endfunction

  function automatic bit ports_busy();
    for (int p = 0; p < NUM_PORTS; p++)
    if (to_issue[p].size() > 0 || to_check[p].size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && ports_busy() && cycle - last_progress > STALL_LIMIT) begin
      for (int p = 0; p < NUM_PORTS; p++)
      if (to_check[p].size() > 0)
        $display(
            "%s waits on frame %0d ctx %0d ref %0d (%0d, %0d) since cycle %0d",
            port_name(
                p
            ),
            to_check[p][0].frame,
            to_check[p][0].ctx,
            to_check[p][0].ref_index,
            to_check[p][0].x,
            to_check[p][0].y,
            to_check[p][0].issued
        );
      $display("writer at frame %0d row %0d", writer_frame, writer_row);
      $fatal(1, "watchdog: no cache response for %0d cycles, mode %s seed %0d", STALL_LIMIT, mode,
             seed);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    process::self().srandom(seed);
    reads_per_port = 48;
    case (mode)
      "random", "edges", "late_fail": ;
      "stall": begin
        request_gap_percent = 60;
        writer_gap_max      = 400;
      end
      "large":                        slot_step = 64'h10_0000;
      default:                        $fatal(1, "unknown mode %s", mode);
    endcase

    make_setups();
    for (int c = 0; c < NUM_CTX; c++) frame_of_ctx[c] = -1;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    last_progress = cycle;

    for (int n = 0; n < FRAMES; n++) begin
      int setup;
      setup = (n < FRAMES / 2) ? 0 : 1;

      // a new setup waits until the old frames are written, as a base change does
      if (n > 0 && setup != frames[n-1].setup) begin
        frames[n].setup = setup;
        while (writer_frame < n) @(posedge clk);
      end
      allocate(n, setup);
      @(posedge clk);
      @(posedge clk);

      for (int k = 0; k < num_refs(n); k++) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (port % NUM_REFS != k) continue;
          for (int window = 0; window < int'(reads_per_port) / 4; window++) begin
            // the estimators run ahead of the warp, so some windows still belong to frame n-1
            if (n > frames[n].first && k < num_refs(n - 1) && $urandom_range(0, 4) == 0)
              make_window(port, n - 1, k);
            else make_window(port, n, k);
          end
        end
      end
      last_progress = cycle;
      // a write of frame n-1 fails after some of its rows were committed and read
      if (mode == "late_fail" && num_refs(n) > 0) begin
        repeat ($urandom_range(100, 600)) @(posedge clk);
        if (writer_frame >= n - 1) begin
          int committed;
          committed = (writer_frame > n - 1) ? int'(blocks_y(n - 1)) : writer_row;
          if (committed > 0) begin
            late_pending_row   = $urandom_range(0, committed - 1);
            late_pending_frame = n - 1;
            late_failures++;
          end
        end
      end
      while (ports_busy()) @(posedge clk);
    end
    repeat (50) @(posedge clk);

    $display("reads %0d (waiting on commit %0d, off x %0d, off y %0d), posts %0d, refills %0d",
             reads_checked, reads_waited, reads_off_x, reads_off_y, posts_taken, refill_count);
    $display("poisoned pixels: %0d by failed burst, %0d by failed slot, failing beats sent %0d",
             poison_burst, poison_slot, refill_err_beats);
    if (mode == "late_fail") $display("late slot failures %0d", late_failures);
    $display("RESULT cache_read_latency_min %0d", latency_min);
    $display("RESULT cache_read_latency_max %0d", latency_max);
    for (int p = 0; p < NUM_PORTS; p++)
    if (to_check[p].size() != 0)
      fail($sformatf("%s: %0d reads open", port_name(p), to_check[p].size()));
    if (reads_checked == 0) fail("no read was checked");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
