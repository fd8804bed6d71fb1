// =============================================================================
// tb_composer.sv : directed testbench of the motion-field composer
// =============================================================================

module tb_composer;
  import vtnr_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned MAX_ERRORS = 1000;
  localparam int unsigned STALL_CYCLES = 200_000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned REFINED = NUM_REFS - 1;
  localparam longint SAD_LIMIT = (longint'(1) << SAD_W) - 1;
  localparam logic [PAGE_W-1:0] SLOT_BASE0 = PAGE_W'('h1000);
  localparam logic [PAGE_W-1:0] SLOT_STRIDE = PAGE_W'('h100);

  // ===========================================================================
  // Clock, reset and unit
  // ===========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  ctx_t         [  NUM_CTX-1:0] ctx_table = '0;
  slot_commit_t [NUM_SLOTS-1:0] slot_commit = '0;

  logic                         desc_in_valid = 1'b0;
  logic                         desc_in_ready;
  desc_t                        desc_in = '0;
  logic                         desc_out_valid;
  logic                         desc_out_ready = 1'b0;
  desc_t                        desc_out;

  logic                         rd_req_valid;
  logic                         rd_req_ready = 1'b0;
  dma_rd_req_t                  rd_req;
  logic                         rd_valid = 1'b0;
  logic         [   WORD_W-1:0] rd_data = '0;
  logic                         rd_last = 1'b0;
  logic                         rd_err = 1'b0;

  logic         [  REFINED-1:0] post_valid;
  logic         [  REFINED-1:0] post_ready = '0;
  cache_post_t  [  REFINED-1:0] post;
  handle_t      [  REFINED-1:0] post_handle = '0;

  logic                         lb_req_valid;
  logic                         lb_req_ready = 1'b0;
  lb_req_t                      lb_req;
  logic                         lb_rsp_valid;
  logic         [   WORD_W-1:0] lb_rsp_data;

  logic         [  REFINED-1:0] cache_req_valid;
  logic         [  REFINED-1:0] cache_req_ready = '0;
  cache_req_t   [  REFINED-1:0] cache_req;
  logic         [  REFINED-1:0] cache_rsp_valid = '0;
  cache_rsp_t   [  REFINED-1:0] cache_rsp = '0;

  always #5 clk = !clk;

  vtnr_composer u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_ctx_table      (ctx_table),
      .i_slot_commit    (slot_commit),
      .i_desc_valid     (desc_in_valid),
      .o_desc_ready     (desc_in_ready),
      .i_desc           (desc_in),
      .o_desc_valid     (desc_out_valid),
      .i_desc_ready     (desc_out_ready),
      .o_desc           (desc_out),
      .o_rd_req_valid   (rd_req_valid),
      .i_rd_req_ready   (rd_req_ready),
      .o_rd_req         (rd_req),
      .i_rd_valid       (rd_valid),
      .i_rd_data        (rd_data),
      .i_rd_last        (rd_last),
      .i_rd_err         (rd_err),
      .o_post_valid     (post_valid),
      .i_post_ready     (post_ready),
      .o_post           (post),
      .i_post_handle    (post_handle),
      .o_lb_req_valid   (lb_req_valid),
      .i_lb_req_ready   (lb_req_ready),
      .o_lb_req         (lb_req),
      .i_lb_rsp_valid   (lb_rsp_valid),
      .i_lb_rsp_data    (lb_rsp_data),
      .o_cache_req_valid(cache_req_valid),
      .i_cache_req_ready(cache_req_ready),
      .o_cache_req      (cache_req),
      .i_cache_rsp_valid(cache_rsp_valid),
      .i_cache_rsp      (cache_rsp)
  );

  // ===========================================================================
  // Test settings
  // ===========================================================================

  string       test;
  int unsigned seed;
  int          width;
  int          height;
  bit          block16;
  int          block;
  int          range;
  int          vec_max;  // largest vector component drawn, quarter pixels
  int          frames;
  int          ready_percent;  // chance of ready on each port, percent
  int          cache_latency_max;
  int          pixel_max;
  bit          flat_refs;  // every reference pixel equal, so costs tie
  int          poison_per_mille;  // per thousand reference pixels
  bit          poison_single;  // one poisoned pixel per reference and frame
  int          field_error_percent;  // per hundred field beats
  int          slot_fail_row;  // -1: no failed slot
  int          fine_fail_block;  // block index from which failed[0] comes in, -1: never
  string       lost_mode;  // which blocks lose v1: none, mid, start, all or random
  int          lost_percent;  // chance of a lost v1 where lost_mode allows one
  int          lost_run;  // blocks lost at the start of each row in mode start
  int          band_lost_percent;  // chance that a lost v1 also lost its band lines
  int          field_fail_row;  // one field row of frame t-1 failed by a read, -1: none
  int          handle_limit;  // window table entries of each stand-in cache
  bit          slow_commit;
  bit          perf;
  int          refs_of_frame                                                            [$];
  int          angles_low;  // K drawn per frame
  int          angles_high;
  bit          level_refs;  // a level step per band of 8 lines in every reference
  bit          extreme;  // samples at 0 or full scale only
  int          need_offsets;  // level offsets of each sign at K >= 2

  int unsigned errors = 0;
  longint      cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: %0d cycles, %0d of %0d blocks out", cycle, blocks_out,
               blocks_total);
      $display("TEST FAILED %0d errors", errors);
      $finish;
    end
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED %0d errors, stopped at cycle %0d", errors, cycle);
      $fatal(1, "error limit reached");
    end
  end

  // Cycles in which the sink holds a valid descriptor are left out of the
  // count without restarting it, so a unit that stops must trip it while the
  // sink's gaps recur.
  int unsigned stall_count = 0;

  always @(posedge clk) begin
    if (!rst_n || (desc_out_valid && desc_out_ready) || blocks_out >= blocks_total)
      stall_count <= 0;
    else if (!(desc_out_valid && !desc_out_ready)) stall_count <= stall_count + 1;
    if (stall_count > STALL_CYCLES) begin
      $display("ERROR watchdog: no descriptor out for %0d cycles, %0d of %0d blocks out",
               STALL_CYCLES, blocks_out, blocks_total);
      $display("TEST FAILED %0d errors", errors + 1);
      $fatal(1, "cycle watchdog expired");
    end
  end

  // ===========================================================================
  // Stored data
  // ===========================================================================

  // Ring lines of the line buffer hold fixed contents, so every block row
  // sees the lines it names.
  int unsigned              lb_pattern[LB_LINES]         [];

  int unsigned              ref_img   [ NUM_CTX]         [REFINED][];
  bit                       ref_poison[ NUM_CTX]         [REFINED][];
  logic        [WORD_W-1:0] dram      [longint unsigned];
  bit                       dram_error[longint unsigned];

  typedef struct {
    longint unsigned addr;
    int              beats;
    int              row;
  } band_req_t;

  band_req_t   band_expect_q    [       $];

  typedef struct {
    cache_req_t req;
    int         seq;
  } read_expect_t;

  typedef struct {
    cache_post_t post;
    int          seq;
  } post_expect_t;

  desc_t        expect_q         [       $];
  int           expect_seq_q     [       $];
  post_expect_t post_expect_q    [ REFINED] [$];
  read_expect_t read_expect_q    [ REFINED] [$];
  handle_t      handle_of        [ REFINED] [int];  // handle given to the post of block seq
  int           seq_total = 0;
  int          blocks_total = 0;
  int          blocks_out = 0;
  int          posts_seen = 0;
  int          frame_end        [int];
  int          failed_seen      [NUM_REFS];
  longint      out_cycle        [       $];
  int          frame_angles     [int];
  int unsigned offsets_seen     [6] [3];  // by K and sign
  int unsigned frames_by_angles [6];
  longint      largest_sad = 0;

  // ===========================================================================
  // Cover points
  // ===========================================================================

  class composer_coverage;
    int angles;
    int sign;
    int reference;

    covergroup cg_composer_level;
      cp_angles: coverpoint angles {bins k[] = {[1 : 5]};}
      cp_sign: coverpoint sign {bins negative = {0}; bins zero = {1}; bins positive = {2};}
      cp_reference: coverpoint reference {bins k[] = {[2 : 4]};}
      x_angles_sign: cross cp_angles, cp_sign;
      x_reference_sign: cross cp_reference, cp_sign;
    endgroup

    function new();
      cg_composer_level = new();
    endfunction

    function void sample_offset(int angles, int offset, int reference);
      this.angles    = angles;
      sign           = offset < 0 ? 0 : offset == 0 ? 1 : 2;
      this.reference = reference;
      cg_composer_level.sample();
    endfunction
  endclass

  composer_coverage cov = new();

  // ===========================================================================
  // Reference model
  // ===========================================================================

  function automatic int clamp_value(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic int floor4(int value);
    return value >>> 2;
  endfunction

  function automatic int cur_pixel(int lb_line, int by, int x, int y);
    int line;
    line = (lb_line + clamp_value(y, 0, height - 1) - by * block) % LB_LINES;
    return int'(lb_pattern[line][clamp_value(x, 0, width-1)]);
  endfunction

  function automatic int ref_pixel(int ctx, int index, int x, int y);
    return int'(ref_img[ctx][index][clamp_value(y, 0, height-1)*width+clamp_value(x, 0, width-1)]);
  endfunction

  // With K >= 2 every difference is reduced by the level offset and the sum
  // saturates.
  function automatic longint block_sad(int ctx, int index, int lb_line, int bx, int by, int vx,
                                       int vy, int off = 0);
    longint total = 0;
    int fx = vx & 3;
    int fy = vy & 3;
    for (int j = 0; j < block; j++) begin
      for (int i = 0; i < block; i++) begin
        int x = bx * block + i;
        int y = by * block + j;
        int ix = x + floor4(vx);
        int iy = y + floor4(vy);
        int a = ref_pixel(ctx, index, ix, iy);
        int b = ref_pixel(ctx, index, ix + 1, iy);
        int c = ref_pixel(ctx, index, ix, iy + 1);
        int d = ref_pixel(ctx, index, ix + 1, iy + 1);
        int r = ((4 - fx) * (4 - fy) * a + fx * (4 - fy) * b + (4 - fx) * fy * c + fx * fy * d + 8)
                >> 4;
        int p = cur_pixel(lb_line, by, x, y);
        total += (r - p - off > 0) ? r - p - off : p + off - r;
      end
    end
    return total > SAD_LIMIT ? SAD_LIMIT : total;
  endfunction

  function automatic int current_sum(int lb_line, int bx, int by);
    int total = 0;
    for (int j = 0; j < block; j++)
    for (int i = 0; i < block; i++) total += cur_pixel(lb_line, by, bx * block + i, by * block + j);
    return total;
  endfunction

  // (Sw - Sb + B^2/2) >>> log2(B^2), Sw over the B x B whole-pixel samples at
  // the predictor rounded to the nearest pixel with ties downward
  function automatic int level_offset(int ctx, int index, int bx, int by, int px, int py,
                                      int block_sum);
    int hx = floor4(px + 1);
    int hy = floor4(py + 1);
    int sum_window = 0;
    int numerator;
    for (int j = 0; j < block; j++)
    for (int i = 0; i < block; i++)
    sum_window += ref_pixel(ctx, index, bx * block + hx + i, by * block + hy + j);
    numerator = sum_window - block_sum + block * block / 2;
    return numerator >>> (block == 16 ? 8 : 6);
  endfunction

  function automatic bit window_poisoned(int ctx, int index, int bx, int by, int px, int py);
    int x0 = bx * block + floor4(px - 1);
    int x1 = bx * block + floor4(px + 1) + block;
    int y0 = by * block + floor4(py - 1);
    int y1 = by * block + floor4(py + 1) + block;
    for (int y = y0; y <= y1; y++) begin
      for (int x = x0; x <= x1; x++) begin
        if (ref_poison[ctx][index][clamp_value(
                y, 0, height-1
            )*width+clamp_value(
                x, 0, width-1
            )]) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic field_entry_t field_entry(longint unsigned field_base, int blocks_x, int ex,
                                               int ey);
    longint unsigned addr = field_base + longint'(ey * blocks_x + ex) * 16;
    logic [WORD_W-1:0] beat = dram[addr>>5];
    return (addr[4]) ? field_entry_t'(beat[255:128]) : field_entry_t'(beat[127:0]);
  endfunction

  function automatic bit field_row_failed(longint unsigned field_base, int blocks_x, int ey);
    longint unsigned first = (field_base + longint'(ey * blocks_x) * 16) >> 5;
    longint unsigned last = (field_base + longint'(ey * blocks_x + blocks_x - 1) * 16) >> 5;
    if (slot_fail_row >= 0 && ey >= slot_fail_row) return 1'b1;
    for (longint unsigned beat = first; beat <= last; beat++) begin
      if (dram_error.exists(beat)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Frames
  // ===========================================================================

  task automatic setup_frame(input int index, input int refs, output ctx_t ctx);
    int ctx_index = index % NUM_CTX;
    int angles = angles_low == angles_high ? angles_low : $urandom_range(angles_low, angles_high);
    int blocks_x;
    int blocks_y;
    longint unsigned field_base;
    int ref_slot0;

    ctx = '0;
    ctx.valid = 1'b1;
    ctx.frame = FRAME_W'(index + 7);
    ctx.cfg.width = DIM_W'(width);
    ctx.cfg.height = DIM_W'(height);
    ctx.cfg.depth = pixel_max > 1023 ? DEPTH_16 : DEPTH_10;
    ctx.cfg.angles = ANGLES_W'(angles);
    frame_angles[index] = angles;
    frames_by_angles[angles]++;
    ctx.cfg.block16 = block16;
    ctx.cfg.search_range = RANGE_W'(range);
    ctx.cfg.hist_depth = 3'd5;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      ctx.cfg.slot_base[s] = SLOT_BASE0 + PAGE_W'(s) * SLOT_STRIDE;
    end
    ctx.geom = geom_of(ctx.cfg);
    ctx.slot = SLOT_W'(index % NUM_SLOTS);
    ctx.num_refs = 3'(refs);
    for (int k = 0; k < NUM_REFS; k++) begin
      ctx.ref_avail[k] = (k < refs);
      ctx.ref_slot[k]  = SLOT_W'((index + 5 * NUM_SLOTS - 1 - k) % NUM_SLOTS);
    end
    blocks_x   = int'(ctx.geom.blocks_x);
    blocks_y   = int'(ctx.geom.blocks_y);

    // field of frame t-1
    ref_slot0  = int'(ctx.ref_slot[0]);
    field_base = {ctx.cfg.slot_base[ref_slot0] + PAGE_W'(ctx.geom.field_offset), 12'b0};
    for (int entry = 0; entry < blocks_x * blocks_y; entry += 2) begin
      logic [WORD_W-1:0] beat;
      for (int half = 0; half < 2; half++) begin
        field_entry_t value;
        value = '0;
        if (entry + half < blocks_x * blocks_y) begin
          for (int k = 0; k < NUM_REFS; k++) begin
            value.vec[k].x = VEC_W'($urandom_range(0, 2 * vec_max) - vec_max);
            value.vec[k].y = VEC_W'($urandom_range(0, 2 * vec_max) - vec_max);
            value.valid[k] = 1'($urandom_range(0, 3) != 0);
          end
        end
        beat[half*128+:128] = value;
      end
      dram[(field_base>>5)+longint'(entry/2)] = beat;
      if ($urandom_range(0, 99) < field_error_percent) begin
        dram_error[(field_base>>5)+longint'(entry/2)] = 1'b1;
      end
      if (field_fail_row >= 0 && entry / blocks_x == field_fail_row) begin
        dram_error[(field_base>>5)+longint'(entry/2)] = 1'b1;
      end
    end

    slot_commit[ref_slot0] = '0;
    slot_commit[ref_slot0].field_rows = slow_commit ? '0 : BY_W'(blocks_y);
    if (slot_fail_row >= 0) begin
      slot_commit[ref_slot0].failed   = 1'b1;
      slot_commit[ref_slot0].fail_row = BY_W'(slot_fail_row);
    end
    if (refs >= 2) begin
      for (int row = 0; row < blocks_y; row++) begin
        band_req_t request;
        int start = row * blocks_x;
        request.addr  = field_base + longint'(start & ~1) * 16;
        request.beats = ((start & 1) + blocks_x + 1) / 2;
        request.row   = row;
        band_expect_q.push_back(request);
      end
    end

    // references 2 to 4
    for (int k = 0; k < REFINED; k++) begin
      int constant = $urandom_range(0, pixel_max);
      ref_img[ctx_index][k]    = new[width * height];
      ref_poison[ctx_index][k] = new[width * height];
      for (int p = 0; p < width * height; p++) begin
        ref_img[ctx_index][k][p]    = flat_refs ? constant : $urandom_range(0, pixel_max);
        ref_poison[ctx_index][k][p] = ($urandom_range(0, 999) < poison_per_mille);
        if (extreme) ref_img[ctx_index][k][p] = $urandom_range(0, 1) * pixel_max;
      end
      if (level_refs) begin
        for (int band = 0; band < (height + 7) / 8; band++) begin
          int level = int'($urandom_range(0, pixel_max)) - pixel_max / 2;
          for (int y = band * 8; y < band * 8 + 8 && y < height; y++)
          for (int x = 0; x < width; x++)
          ref_img[ctx_index][k][y*width+x] =
              clamp_value(int'(ref_img[ctx_index][k][y*width+x]) + level, 0, pixel_max);
        end
      end
      if (poison_single) begin
        ref_poison[ctx_index][k][$urandom_range(0, width*height-1)] = 1'b1;
      end
    end

    ctx_table[ctx_index] = ctx;
  endtask

  // Expected outputs, posts and reads of one frame, from the specification's rules
  task automatic model_frame(input int index, input ctx_t ctx, input desc_t descs[$],
                             input int first_seq);
    int ctx_index = index % NUM_CTX;
    int blocks_x = int'(ctx.geom.blocks_x);
    int refs = int'(ctx.num_refs);
    int ref_slot0 = int'(ctx.ref_slot[0]);
    longint unsigned field_base;
    bit field_sticky = 1'b0;
    bit window_sticky[REFINED];
    bit good_valid = 1'b0;
    int good_x = 0;
    int good_y = 0;
    int limit = 4 * range;

    field_base = {ctx.cfg.slot_base[ref_slot0] + PAGE_W'(ctx.geom.field_offset), 12'b0};
    foreach (window_sticky[k]) window_sticky[k] = 1'b0;

    foreach (descs[n]) begin
      desc_t desc = descs[n];
      desc_t want = desc;
      int bx = int'(desc.bx);
      int by = int'(desc.by);
      int seq = first_seq + n;
      int base_x;
      int base_y;
      int pred_x[REFINED];
      int pred_y[REFINED];

      // last good v1 of the row
      if (bx == 0) good_valid = 1'b0;
      if (!desc.v1_lost) begin
        base_x = int'(desc.vec[0].x);
        base_y = int'(desc.vec[0].y);
        good_valid = 1'b1;
        good_x = base_x;
        good_y = base_y;
      end else if (good_valid) begin
        base_x = good_x;
        base_y = good_y;
      end else if (!desc.coarse_lost) begin
        base_x = 4 * int'(desc.centre.x);
        base_y = 4 * int'(desc.centre.y);
      end else begin
        base_x = 0;
        base_y = 0;
      end
      base_x = clamp_value(base_x, -limit, limit);
      base_y = clamp_value(base_y, -limit, limit);

      if (refs >= 2) begin
        // field lookup, every flag clear in a failed row
        int cx = clamp_value(bx * block + block / 2 + floor4(base_x), 0, width - 1);
        int cy = clamp_value(by * block + block / 2 + floor4(base_y), 0, height - 1);
        int ex = cx / block;
        int ey = cy / block;
        bit row_failed = field_row_failed(field_base, blocks_x, ey);
        field_entry_t entry = field_entry(field_base, blocks_x, ex, ey);
        if (row_failed) field_sticky = 1'b1;
        for (int k = 0; k < REFINED; k++) begin
          if (!row_failed && entry.valid[k]) begin
            pred_x[k] = base_x + int'(entry.vec[k].x);
            pred_y[k] = base_y + int'(entry.vec[k].y);
          end else begin
            pred_x[k] = (k + 2) * base_x;
            pred_y[k] = (k + 2) * base_y;
          end
          pred_x[k] = clamp_value(pred_x[k], -limit, limit);
          pred_y[k] = clamp_value(pred_y[k], -limit, limit);
        end
        want.failed[0] = desc.failed[0] || field_sticky;

        // refinement
        for (int k = 0; k < refs - 1; k++) begin
          longint best = -1;
          int best_l1 = 0;
          int best_x = 0;
          int best_y = 0;
          int offset = 0;
          post_expect_t expected_post;
          if (frame_angles[index] >= 2)
            offset = level_offset(ctx_index, k, bx, by, pred_x[k], pred_y[k],
                                  int'(desc.block_sum));
          offsets_seen[frame_angles[index]][offset < 0 ? 0 : offset == 0 ? 1 : 2]++;
          cov.sample_offset(frame_angles[index], offset, k + 2);
          for (int dy = -1; dy <= 1; dy++) begin
            for (int dx = -1; dx <= 1; dx++) begin
              int vx = pred_x[k] + dx;
              int vy = pred_y[k] + dy;
              longint cost;
              int l1;
              if (vx < -limit || vx > limit || vy < -limit || vy > limit) continue;
              cost = block_sad(ctx_index, k, int'(desc.lb_line), bx, by, vx, vy, offset);
              l1   = (vx < 0 ? -vx : vx) + (vy < 0 ? -vy : vy);
              if (best < 0 || cost < best || (cost == best && l1 < best_l1)) begin
                best = cost;
                best_l1 = l1;
                best_x = vx;
                best_y = vy;
              end
            end
          end

          // one post a block and cache, then one or two reads a window line
          expected_post.seq = seq;
          expected_post.post.ctx = CTX_W'(ctx_index);
          expected_post.post.x0 = (DIM_W + 2)'(bx * block + floor4(pred_x[k] - 1));
          expected_post.post.y0 = (DIM_W + 2)'(by * block + floor4(pred_y[k] - 1));
          expected_post.post.width = 6'(floor4(pred_x[k] + 1) - floor4(pred_x[k] - 1) + block + 1);
          expected_post.post.height = 6'(floor4(pred_y[k] + 1) - floor4(pred_y[k] - 1) + block + 1);
          post_expect_q[k].push_back(expected_post);
          for (int y = floor4(pred_y[k] - 1); y <= floor4(pred_y[k] + 1) + block; y++) begin
            read_expect_t read;
            int           x0 = floor4(pred_x[k] - 1);
            read.seq        = seq;
            read.req.handle = '0;
            read.req.ctx    = CTX_W'(ctx_index);
            read.req.x      = (DIM_W + 2)'(bx * block + x0);
            read.req.y      = (DIM_W + 2)'(by * block + y);
            read_expect_q[k].push_back(read);
            if (floor4(pred_x[k] + 1) + block - x0 + 1 > SEG_PIXELS) begin
              read.req.x = (DIM_W + 2)'(bx * block + x0 + SEG_PIXELS);
              read_expect_q[k].push_back(read);
            end
          end

          if (window_poisoned(ctx_index, k, bx, by, pred_x[k], pred_y[k])) begin
            window_sticky[k] = 1'b1;
          end
          want.vec[k+1].x = VEC_W'(best_x);
          want.vec[k+1].y = VEC_W'(best_y);
          want.sad[k+1] = SAD_W'(best);
          if (best > largest_sad) largest_sad = best;
          want.sad_valid[k+1] = 1'b1;
          want.failed[k+1] = desc.failed[k+1] || window_sticky[k];
          want.posted[k+1] = 1'b1;
        end
      end
      expect_q.push_back(want);
      expect_seq_q.push_back(seq);
    end
  endtask

  task automatic run_frame(input int index, input int refs, inout int rowseq);
    ctx_t  ctx;
    desc_t descs[$];
    int    blocks_x;
    int    blocks_y;
    int    fail_from;
    int    span;
    bit    lost_seen = 1'b0;

    // the context is reused four frames later
    while (index >= NUM_CTX && blocks_out < frame_end[index-NUM_CTX]) @(posedge clk);
    setup_frame(index, refs, ctx);
    blocks_x  = int'(ctx.geom.blocks_x);
    blocks_y  = int'(ctx.geom.blocks_y);
    fail_from = fine_fail_block < 0 ? blocks_x * blocks_y : fine_fail_block;
    span      = (range + 3) / 4;

    for (int by = 0; by < blocks_y; by++) begin
      for (int bx = 0; bx < blocks_x; bx++) begin
        desc_t desc;
        desc = '0;
        desc.ctx = CTX_W'(index % NUM_CTX);
        desc.rowseq = ROWSEQ_W'(rowseq);
        desc.lb_line = LB_LINE_W'((rowseq * block) % LB_LINES);
        desc.dec_group = DEC_GROUP_W'($urandom);
        desc.bx = BX_W'(bx);
        desc.by = BY_W'(by);
        desc.row_last = (bx == blocks_x - 1);
        desc.frame_last = desc.row_last && (by == blocks_y - 1);
        desc.block_sum = SUM_W'($urandom);
        if (angles_high >= 2)
          desc.block_sum = SUM_W'(current_sum(int'(desc.lb_line), bx, by));
        desc.dev_sum = SAD_W'($urandom);
        desc.dev_valid = 1'($urandom);
        desc.coarse.x = VEC_W'($urandom_range(0, 2 * span) - span);
        desc.coarse.y = VEC_W'($urandom_range(0, 2 * span) - span);
        desc.centre.x = VEC_W'($urandom_range(0, 2 * range) - range);
        desc.centre.y = VEC_W'($urandom_range(0, 2 * range) - range);
        desc.vec_valid = NUM_REFS'($urandom);
        desc.sad_valid = NUM_REFS'($urandom);
        for (int k = 0; k < NUM_REFS; k++) begin
          desc.vec[k] = 16'($urandom);
          desc.sad[k] = SAD_W'($urandom);
        end
        desc.vec[0].x = VEC_W'($urandom_range(0, 2 * vec_max) - vec_max);
        desc.vec[0].y = VEC_W'($urandom_range(0, 2 * vec_max) - vec_max);
        desc.failed = (fine_fail_block >= 0) ? NUM_REFS'($urandom_range(0, 15)) & 4'b1110 : '0;
        desc.keep = NUM_REFS'($urandom);

        // a lost v1 excludes reference 1 from its block on
        case (lost_mode)
          "mid":    desc.v1_lost = bx > 0 && $urandom_range(0, 99) < lost_percent;
          "start":  desc.v1_lost = bx < lost_run;
          "all":    desc.v1_lost = 1'b1;
          "random": desc.v1_lost = $urandom_range(0, 99) < lost_percent;
          default:  desc.v1_lost = 1'b0;
        endcase
        desc.coarse_lost = desc.v1_lost && $urandom_range(0, 99) < band_lost_percent;
        lost_seen = lost_seen || desc.v1_lost;
        desc.failed[0] = (by * blocks_x + bx >= fail_from) || lost_seen;

        // the fine estimator's own window, posted to cache 0
        desc.posted = {3'b000, 1'($urandom)};
        desc.handle = '0;
        desc.handle[0] = handle_t'($urandom);
        descs.push_back(desc);
      end
      rowseq++;
    end

    model_frame(index, ctx, descs, seq_total);
    seq_total += descs.size();
    blocks_total += descs.size();
    frame_end[index] = blocks_total;

    foreach (descs[n]) begin
      @(negedge clk);
      while (!perf && $urandom_range(0, 99) >= ready_percent) @(negedge clk);
      desc_in_valid = 1'b1;
      desc_in = descs[n];
      @(posedge clk);
      while (!desc_in_ready) @(posedge clk);
      @(negedge clk);
      desc_in_valid = 1'b0;
      desc_in = '0;
    end
  endtask


  // ===========================================================================
  // Output check
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      desc_out_ready <= perf || ($urandom_range(0, 99) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && desc_out_valid && desc_out_ready) begin
      if (expect_q.size() == 0) begin
        $display("ERROR unexpected block ctx %0d (%0d, %0d)", desc_out.ctx, desc_out.bx,
                 desc_out.by);
        errors++;
      end else begin
        desc_t want;
        desc_t got;
        int    seq;
        want = expect_q.pop_front();
        seq  = expect_seq_q.pop_front();
        got  = desc_out;

        // each posted window carries the handle its post was given
        for (int k = 1; k < NUM_REFS; k++) begin
          if (want.posted[k]) begin
            if (handle_of[k-1].exists(seq)) begin
              want.handle[k] = handle_of[k-1][seq];
            end else begin
              $display("ERROR block ctx %0d (%0d, %0d) left before its post to cache %0d",
                       want.ctx, want.bx, want.by, k);
              errors++;
            end
          end else if (!got.posted[k]) begin
            got.handle[k] = want.handle[k];
          end
        end

        // vectors and costs of a failed reference are undefined
        for (int k = 0; k < NUM_REFS; k++) begin
          if (want.failed[k] && got.failed[k]) begin
            got.vec[k] = want.vec[k];
            got.sad[k] = want.sad[k];
          end
        end
        if (got !== want) begin
          if (errors < 20) begin
            $display("ERROR block ctx %0d (%0d, %0d) at cycle %0d, v1 lost %0b, band lost %0b",
                     want.ctx, want.bx, want.by, cycle, want.v1_lost, want.coarse_lost);
            for (int k = 0; k < NUM_REFS; k++) begin
              $display(
                  "  index %0d: want vec (%0d, %0d) sad %0d valid %0b failed %0b posted %0b handle %0d",
                  k, int'(want.vec[k].x), int'(want.vec[k].y), int'(want.sad[k]),
                  want.sad_valid[k], want.failed[k], want.posted[k], want.handle[k]);
              $display(
                  "  index %0d: got  vec (%0d, %0d) sad %0d valid %0b failed %0b posted %0b handle %0d",
                  k, int'(got.vec[k].x), int'(got.vec[k].y), int'(got.sad[k]), got.sad_valid[k],
                  got.failed[k], got.posted[k], got.handle[k]);
            end
          end
          errors++;
        end
        release_q.push_back(want.posted);
      end
      blocks_out <= blocks_out + 1;
      for (int k = 0; k < NUM_REFS; k++) begin
        if (desc_out.failed[k]) failed_seen[k]++;
      end
      out_cycle.push_back(cycle);
    end
  end

  // ===========================================================================
  // Posts and window tables of the stand-in caches
  // ===========================================================================

  // Handles are given in ring order and released in block order once a block
  // has left, as the warp does after its load. A full table holds the post.
  bit [NUM_REFS-1:0] release_q   [$];
  int                live        [REFINED];
  int                release_due = 0;

  initial foreach (live[k]) live[k] = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < REFINED; k++) begin
        if (post_valid[k] && post_ready[k]) begin
          posts_seen++;
          if (post_expect_q[k].size() == 0) begin
            $display("ERROR post %0d at (%0d, %0d) %0dx%0d not expected", k + 1,
                     int'(post[k].x0), int'(post[k].y0), int'(post[k].width),
                     int'(post[k].height));
            errors++;
          end else begin
            post_expect_t expected;
            expected = post_expect_q[k].pop_front();
            if (expected.post != post[k]) begin
              $display(
                  "ERROR post %0d of block %0d at (%0d, %0d) %0dx%0d, expected (%0d, %0d) %0dx%0d",
                  k + 1, expected.seq, int'(post[k].x0), int'(post[k].y0), int'(post[k].width),
                  int'(post[k].height), int'(expected.post.x0), int'(expected.post.y0),
                  int'(expected.post.width), int'(expected.post.height));
              errors++;
            end
            handle_of[k][expected.seq] = post_handle[k];
          end
          post_handle[k] <= post_handle[k] + 1'b1;
          live[k]++;
        end
      end

      // one block's handles released at a time, after a random wait
      if (release_q.size() != 0) begin
        if (release_due == 0) begin
          bit [NUM_REFS-1:0] posted;
          posted = release_q.pop_front();
          for (int k = 0; k < REFINED; k++) if (posted[k+1]) live[k]--;
          release_due = perf ? 0 : $urandom_range(0, 6);
        end else begin
          release_due--;
        end
      end

      for (int k = 0; k < REFINED; k++) begin
        post_ready[k] <= (perf || $urandom_range(0, 99) < ready_percent) && live[k] < handle_limit;
      end
    end
  end

  // ===========================================================================
  // Field band reads
  // ===========================================================================

  band_req_t dram_q         [$];
  int        beat_index = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      rd_req_ready <= perf || ($urandom_range(0, 99) < ready_percent);
      if (rd_req_valid && rd_req_ready) begin
        band_req_t request;
        band_req_t want;
        ctx_t      ctx;
        ctx = ctx_table[rd_req.ctx];
        request.addr = rd_req.addr;
        request.beats = int'(rd_req.beats);
        if (band_expect_q.size() == 0) begin
          $display("ERROR unexpected band read at 0x%0h", rd_req.addr);
          errors++;
        end else begin
          want = band_expect_q.pop_front();
          request.row = want.row;
          if (want.addr != request.addr || want.beats != request.beats) begin
            $display("ERROR band read of row %0d: want 0x%0h x %0d, got 0x%0h x %0d", want.row,
                     want.addr, want.beats, request.addr, request.beats);
            errors++;
          end
          if (int'(slot_commit[rd_req.slot].field_rows) <= want.row) begin
            $display("ERROR band row %0d read before its commit", want.row);
            errors++;
          end
        end
        if (rd_req.frame != ctx.frame || rd_req.slot != ctx.ref_slot[0]) begin
          $display("ERROR band read names frame %0d slot %0d", rd_req.frame, rd_req.slot);
          errors++;
        end
        dram_q.push_back(request);
      end

      rd_valid <= 1'b0;
      rd_last  <= 1'b0;
      rd_err   <= 1'b0;
      if (dram_q.size() != 0 && (perf || $urandom_range(0, 99) < ready_percent)) begin
        longint unsigned beat;
        beat = (dram_q[0].addr >> 5) + longint'(beat_index);
        rd_valid <= 1'b1;
        rd_data  <= dram.exists(beat) ? dram[beat] : WORD_W'(0);
        rd_err   <= dram_error.exists(beat);
        rd_last  <= (beat_index == dram_q[0].beats - 1);
        if (beat_index == dram_q[0].beats - 1) begin
          beat_index = 0;
          void'(dram_q.pop_front());
        end else begin
          beat_index++;
        end
      end
    end
  end

  // Commit counters that creep up when slow_commit is set
  always @(posedge clk) begin
    if (rst_n && slow_commit && (cycle % 400 == 0)) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_commit[s].field_rows < BY_W'(64)) begin
          slot_commit[s].field_rows <= slot_commit[s].field_rows + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Line buffer
  // ===========================================================================

  function automatic logic [WORD_W-1:0] lb_word(int line, int word);
    logic [WORD_W-1:0] data;
    for (int i = 0; i < STRIP_PIXELS; i++) begin
      int unsigned value = lb_pattern[line%LB_LINES][word*16+i];
      data[i*PIXEL_W+:PIXEL_W] = value[PIXEL_W-1:0];
    end
    return data;
  endfunction

  logic [LB_RD_LATENCY-1:0]             lb_pipe_valid = '0;
  logic [LB_RD_LATENCY-1:0][WORD_W-1:0] lb_pipe_data;

  always @(posedge clk) begin
    if (rst_n) begin
      logic [WORD_W-1:0] word;
      lb_req_ready <= perf || ($urandom_range(0, 99) < ready_percent);
      word = lb_word(int'(lb_req.line), int'(lb_req.word));
      lb_pipe_valid <= {lb_pipe_valid[LB_RD_LATENCY-2:0], lb_req_valid && lb_req_ready};
      lb_pipe_data  <= {lb_pipe_data[LB_RD_LATENCY-2:0], word};
      if (lb_req_valid && lb_req_ready && lb_req.write) begin
        $display("ERROR line-buffer write from the composer");
        errors++;
      end
    end
  end

  assign lb_rsp_valid = lb_pipe_valid[LB_RD_LATENCY-1];
  assign lb_rsp_data  = lb_pipe_data[LB_RD_LATENCY-1];

  // ===========================================================================
  // Caches 1 to 3
  // ===========================================================================

  typedef struct {
    longint     due;
    cache_rsp_t rsp;
  } pending_t;

  pending_t cache_q[REFINED][$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < REFINED; k++) begin
        cache_req_ready[k] <= perf || ($urandom_range(0, 99) < ready_percent);
        if (cache_req_valid[k] && cache_req_ready[k]) begin
          pending_t   item;
          cache_req_t request;
          ctx_t       ctx;
          int         x;
          int         y;
          int         ctx_index;
          request = cache_req[k];
          ctx = ctx_table[request.ctx];
          x = int'(request.x);
          y = int'(request.y);
          ctx_index = int'(request.ctx);
          if (!ctx.valid || !ctx.ref_avail[k+1]) begin
            $display("ERROR cache %0d read for a missing reference", k + 1);
            errors++;
          end
          if (read_expect_q[k].size() == 0) begin
            $display("ERROR cache %0d read at (%0d, %0d) not expected", k + 1, x, y);
            errors++;
          end else begin
            read_expect_t expected;
            cache_req_t   want;
            expected = read_expect_q[k].pop_front();
            want = expected.req;
            if (!handle_of[k].exists(expected.seq)) begin
              $display("ERROR cache %0d read at (%0d, %0d) of block %0d before its post", k + 1,
                       x, y, expected.seq);
              errors++;
            end else begin
              want.handle = handle_of[k][expected.seq];
            end
            if (want != request) begin
              $display(
                  "ERROR cache %0d read of block %0d at (%0d, %0d) handle %0d, expected (%0d, %0d) handle %0d",
                  k + 1, expected.seq, x, y, int'(request.handle), int'(want.x), int'(want.y),
                  int'(want.handle));
              errors++;
            end
          end
          item.rsp = '0;
          item.rsp.line_outside = (y < 0) || (y >= height);
          for (int i = 0; i < SEG_PIXELS; i++) begin
            int cx;
            int cy;
            cx = clamp_value(x + i, 0, width - 1);
            cy = clamp_value(y, 0, height - 1);
            item.rsp.pixels[i] = PIXEL_W'(ref_img[ctx_index][k][cy*width+cx]);
            item.rsp.poison[i] = ref_poison[ctx_index][k][cy*width+cx];
            item.rsp.outside[i] = (x + i < 0) || (x + i >= width);
          end
          item.due = cycle + longint'($urandom_range(1, cache_latency_max));
          if (cache_q[k].size() != 0 && item.due <= cache_q[k][$].due) begin
            item.due = cache_q[k][$].due + 1;
          end
          cache_q[k].push_back(item);
        end
        cache_rsp_valid[k] <= 1'b0;
        if (cache_q[k].size() != 0 && cache_q[k][0].due <= cycle) begin
          pending_t item;
          item = cache_q[k].pop_front();
          cache_rsp_valid[k] <= 1'b1;
          cache_rsp[k]       <= item.rsp;
        end
      end
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  task automatic configure();
    if (!$value$plusargs("test=%s", test)) test = "basic8";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (offsets_seen[k, sign]) offsets_seen[k][sign] = 0;
    foreach (frames_by_angles[k]) frames_by_angles[k] = 0;
    width = 64;
    height = 40;
    vec_max = 0;
    block16 = 1'b0;
    range = 8;
    frames = 2;
    ready_percent = 70;
    cache_latency_max = 12;
    pixel_max = 1023;
    flat_refs = 1'b0;
    poison_per_mille = 0;
    poison_single = 1'b0;
    field_error_percent = 0;
    slot_fail_row = -1;
    fine_fail_block = -1;
    lost_mode = "none";
    lost_percent = 0;
    lost_run = 0;
    band_lost_percent = 0;
    field_fail_row = -1;
    handle_limit = NUM_HANDLES;
    slow_commit = 1'b0;
    perf = 1'b0;
    refs_of_frame = {4, 4};
    angles_low = 1;
    angles_high = 1;
    level_refs = 1'b0;
    extreme = 1'b0;
    need_offsets = 0;
    case (test)
      "basic8": ;
      "basic16": begin
        block16 = 1'b1;
        width   = 80;
        height  = 40;
        range   = 16;
      end
      "edges": begin
        width = 70;
        height = 37;
        range = 16;
        frames = 3;
        refs_of_frame = {4, 3, 2};
      end
      "edges16": begin
        block16 = 1'b1;
        width = 66;
        height = 33;
        range = 4;
        frames = 3;
        refs_of_frame = {2, 4, 3};
      end
      "refs": begin
        frames = 6;
        refs_of_frame = {0, 1, 2, 3, 4, 1};
      end
      "ties": begin
        flat_refs = 1'b1;
        range = 4;
        frames = 2;
      end
      "ties_small": begin
        pixel_max = 1;
        frames = 3;
        refs_of_frame = {4, 4, 4};
      end
      "poison_single": begin
        poison_single = 1'b1;
        frames = 4;
        refs_of_frame = {4, 4, 4, 4};
      end
      "poison_single16": begin
        poison_single = 1'b1;
        block16 = 1'b1;
        width = 80;
        height = 48;
        range = 16;
        frames = 4;
        refs_of_frame = {4, 4, 4, 4};
      end
      "field_err": begin
        field_error_percent = 8;
        frames = 3;
        refs_of_frame = {4, 4, 3};
      end
      "slot_fail": begin
        slot_fail_row = 3;
        frames = 2;
      end
      "poison": begin
        poison_per_mille = 2;
        frames = 3;
        refs_of_frame = {4, 4, 4};
      end
      "fine_fail": begin
        fine_fail_block = 11;
        frames = 2;
      end
      "lost_mid": begin
        lost_mode = "mid";
        lost_percent = 40;
        frames = 3;
        refs_of_frame = {4, 4, 3};
      end
      "lost_start": begin
        lost_mode = "start";
        lost_run = 2;
        range = 6;
        frames = 2;
      end
      "lost_start_band": begin
        lost_mode = "start";
        lost_run = 3;
        band_lost_percent = 100;
        block16 = 1'b1;
        width = 80;
        height = 48;
        range = 14;
        frames = 2;
      end
      "field_row": begin
        field_fail_row = 2;
        vec_max = 8;
        frames = 2;
      end
      "lost_mix": begin
        lost_mode = "random";
        lost_percent = 30;
        band_lost_percent = 50;
        field_error_percent = 5;
        poison_per_mille = 1;
        handle_limit = 3;
        frames = 4;
        refs_of_frame = {4, 2, 4, 3};
      end
      "handles_few": begin
        handle_limit = 1;
        frames = 2;
      end
      "commit": begin
        slow_commit = 1'b1;
        frames = 1;
        refs_of_frame = {4};
      end
      "perf8": begin
        perf = 1'b1;
        width = 256;
        height = 64;
        range = 16;
        cache_latency_max = 3;
        frames = 1;
        refs_of_frame = {4};
      end
      "perf16": begin
        perf = 1'b1;
        block16 = 1'b1;
        width = 256;
        height = 64;
        range = 16;
        cache_latency_max = 3;
        frames = 1;
        refs_of_frame = {4};
      end
      // level-compensated refinement at K >= 2
      "level8": begin
        angles_low = 2;
        angles_high = MAX_ANGLES;
        level_refs = 1'b1;
        width = 70;
        height = 45;
        range = 16;
        frames = 4;
        refs_of_frame = {4, 3, 4, 4};
        need_offsets = 40;
      end
      "level16": begin
        angles_low = 2;
        angles_high = MAX_ANGLES;
        level_refs = 1'b1;
        block16 = 1'b1;
        width = 162;
        height = 98;
        range = 12;
        frames = 4;
        refs_of_frame = {4, 4, 2, 4};
        need_offsets = 10;
      end
      "level_k1": begin
        level_refs = 1'b1;
        width = 70;
        height = 45;
        range = 16;
        frames = 3;
        refs_of_frame = {4, 4, 3};
      end
      "level_mixed": begin
        angles_low = 1;
        angles_high = MAX_ANGLES;
        level_refs = 1'b1;
        lost_mode = "random";
        lost_percent = 20;
        band_lost_percent = 50;
        field_error_percent = 4;
        poison_per_mille = 1;
        frames = 6;
        refs_of_frame = {4, 2, 4, 3, 4, 4};
      end
      // full-scale samples at 16x16 and 16-bit depth, where the SAD is widest
      "level_extreme": begin
        angles_low = 2;
        angles_high = MAX_ANGLES;
        extreme = 1'b1;
        pixel_max = 65535;
        block16 = 1'b1;
        width = 64;
        height = 48;
        range = 8;
        frames = 3;
        refs_of_frame = {4, 4, 4};
      end
      default: begin
        $display("ERROR unknown test %s", test);
        $finish;
      end
    endcase
    void'($value$plusargs("fine_fail_block=%d", fine_fail_block));
    if ($value$plusargs("lost=%s", lost_mode)) lost_percent = 100;
    block   = block16 ? 16 : 8;
    // small vectors in the timing tests keep all nine candidates in range
    if (vec_max == 0) vec_max = perf ? range : 4 * range;
    for (int line = 0; line < LB_LINES; line++) begin
      int words = (width + 15) / 16;
      lb_pattern[line] = new[LB_WORDS * 16];
      for (int x = 0; x < LB_WORDS * 16; x++) begin
        lb_pattern[line][x] = (x < width) ? $urandom_range(0, pixel_max) :
            lb_pattern[line][width-1];
        if (extreme && x < width) lb_pattern[line][x] = $urandom_range(0, 1) * pixel_max;
      end
      if (words == 0) $display("ERROR empty line");
    end
  endtask

  initial begin
    int rowseq = 0;
    configure();
    $display("test %s seed %0d: %0dx%0d, B = %0d, R = %0d, %0d frame(s)", test, seed, width,
             height, block, range, frames);
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int index = 0; index < frames; index++) begin
      run_frame(index, refs_of_frame[index], rowseq);
    end
    while (blocks_out < blocks_total) @(posedge clk);
    repeat (20) @(posedge clk);

    if (expect_q.size() != 0) begin
      $display("ERROR %0d blocks missing", expect_q.size());
      errors++;
    end
    for (int k = 0; k < REFINED; k++) begin
      if (read_expect_q[k].size() != 0) begin
        $display("ERROR %0d window reads of cache %0d never made", read_expect_q[k].size(), k + 1);
        errors++;
      end
      if (post_expect_q[k].size() != 0) begin
        $display("ERROR %0d posts to cache %0d never made", post_expect_q[k].size(), k + 1);
        errors++;
      end
    end
    if (band_expect_q.size() != 0) begin
      $display("ERROR %0d band rows never read", band_expect_q.size());
      errors++;
    end

    if (perf) begin
      // steady state: from the second block row to the last block
      int     first;
      longint span;
      real    per_block;
      int     budget;
      string  suffix;
      first     = width / block;
      span      = out_cycle[blocks_total-1] - out_cycle[first];
      per_block = real'(span) / real'(blocks_total - 1 - first);
      budget    = (9 * block * block) / 10;
      suffix    = (lost_mode == "all") ? "_lost" : "";
      $display("RESULT composer_cycles_per_block_b%0d%s = %0.1f (limit %0d)", block, suffix,
               per_block, budget);
      if (per_block > real'(budget)) begin
        $display("ERROR %0.1f cycles a block exceeds %0d", per_block, budget);
        errors++;
      end
    end

    $display("%0d blocks, %0d posts taken, %0d cycles, failed flags per index %0d %0d %0d %0d",
             blocks_out, posts_seen, cycle, failed_seen[0], failed_seen[1], failed_seen[2],
             failed_seen[3]);
    for (int k = 1; k <= MAX_ANGLES; k++)
      if (frames_by_angles[k] != 0)
        $display("K=%0d: %0d frames, level offsets negative %0d zero %0d positive %0d", k,
                 frames_by_angles[k], offsets_seen[k][0], offsets_seen[k][1], offsets_seen[k][2]);
    $display("largest SAD compared %0d", largest_sad);
    if (offsets_seen[1][0] != 0 || offsets_seen[1][2] != 0) begin
      $display("ERROR testbench: a level offset at K = 1");
      errors++;
    end
    if (need_offsets != 0) begin
      int unsigned negative = 0;
      int unsigned positive = 0;
      for (int k = 2; k <= MAX_ANGLES; k++) begin
        negative += offsets_seen[k][0];
        positive += offsets_seen[k][2];
      end
      if (negative < need_offsets || positive < need_offsets) begin
        $display("ERROR goal not reached: %0d negative and %0d positive offsets, %0d needed",
                 negative, positive, need_offsets);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
