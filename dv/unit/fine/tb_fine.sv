// =============================================================================
// tb_fine.sv : unit testbench of the fine motion estimator
// =============================================================================

module tb_fine;
  import vtnr_pkg::*;
  import tb_fine_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned RESET_CYCLES = 4;
  localparam longint WATCHDOG_CYCLES = 50_000;  // without an output while blocks are pending
  localparam longint MAX_CYCLES = 4_000_000;
  localparam int unsigned MAX_REPORTS = 12;
  localparam int unsigned MAX_ERRORS = 1000;
  localparam int unsigned WARMUP_BLOCKS = 16;
  localparam int unsigned DRAIN_CYCLES = 200;

  localparam real BUDGET_B8 = 57.6;  // 0.9 x B x B
  localparam real BUDGET_B16 = 230.4;

  localparam int LATENCY_FAST = 0;  // one or two cycles
  localparam int LATENCY_RANDOM = 1;  // mostly short, a few misses
  localparam int LATENCY_SLOW = 2;  // many misses

  // ===========================================================================
  // Clock, reset and unit
  // ===========================================================================

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  ctx_t       [NUM_CTX-1:0] ctx_table;

  logic                     desc_in_valid = 1'b0;
  logic                     desc_in_ready;
  desc_t                    desc_in;
  logic                     desc_out_valid;
  logic                     desc_out_ready = 1'b0;
  desc_t                    desc_out;

  logic                     lb_req_valid;
  logic                     lb_req_ready = 1'b0;
  lb_req_t                  lb_req;
  logic                     lb_rsp_valid = 1'b0;
  logic       [ WORD_W-1:0] lb_rsp_data = '0;

  logic                     cache_req_valid;
  logic                     cache_req_ready = 1'b0;
  cache_req_t               cache_req;
  logic                     cache_rsp_valid = 1'b0;
  cache_rsp_t               cache_rsp = '0;

  always #5 clk = !clk;

  vtnr_fine u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_ctx_table      (ctx_table),
      .i_desc_valid     (desc_in_valid),
      .o_desc_ready     (desc_in_ready),
      .i_desc           (desc_in),
      .o_desc_valid     (desc_out_valid),
      .i_desc_ready     (desc_out_ready),
      .o_desc           (desc_out),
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

  string                    test;
  int unsigned              seed;

  int                       out_ready_percent = 100;
  int                       lb_ready_percent = 100;
  int                       cache_ready_percent = 100;
  int                       cache_latency = LATENCY_FAST;
  int                       gap_percent = 0;
  int                       edge_tile_percent = 50;
  int                       lost_percent = 10;  // blocks whose band lines failed
  int                       angles_low = 1;  // K drawn per frame
  int                       angles_high = 1;
  int                       depth_fixed = -1;  // -1 draws the depth
  int                       tie_percent = 0;  // blocks moved onto a rounding tie
  int unsigned              ties_forced = 0;

  // ===========================================================================
  // Cover points
  // ===========================================================================

  localparam int SIGN_NEGATIVE = 0;
  localparam int SIGN_ZERO = 1;
  localparam int SIGN_POSITIVE = 2;

  class fine_coverage;
    int angles;
    int sign;
    bit block16;

    covergroup cg_fine_level;
      cp_angles: coverpoint angles {bins k[] = {[1 : 5]};}
      cp_sign: coverpoint sign {bins negative = {0}; bins zero = {1}; bins positive = {2};}
      cp_block: coverpoint block16 {bins b8 = {0}; bins b16 = {1};}
      x_angles_sign: cross cp_angles, cp_sign;
      x_block_sign: cross cp_block, cp_sign;
    endgroup

    function new();
      cg_fine_level = new();
    endfunction

    function void sample_block(int angles, int offset, bit block16);
      this.angles  = angles;
      sign         = offset < 0 ? SIGN_NEGATIVE : offset == 0 ? SIGN_ZERO : SIGN_POSITIVE;
      this.block16 = block16;
      cg_fine_level.sample();
    endfunction
  endclass

  fine_coverage             cov = new();
  int unsigned              offsets_seen                 [6] [3];  // by K and sign
  int unsigned              frames_by_angles             [6];
  int unsigned              largest_sad = 0;
  int unsigned              need_offsets = 0;  // of each sign at K >= 2
  int unsigned              need_sad = 0;  // largest SAD_0 compared

  // ===========================================================================
  // Bench state
  // ===========================================================================

  fine_frame                frame_of                     [ NUM_CTX];
  int                       ctx_pending                  [ NUM_CTX];
  fine_expect               expect_q                     [       $];
  int                       row_pending                  [int];
  int                       line_row                     [LB_LINES];
  logic        [WORD_W-1:0] lb_mem                       [LB_LINES] [LB_WORDS];
  int                       lineseq = 0;
  int                       row_count = 0;
  int                       next_ctx = 0;
  int                       frame_number = 1;
  bit                       abort = 1'b0;

  longint                   cycle = 0;
  longint                   out_time                     [       $];
  int unsigned              errors = 0;
  int unsigned              blocks_checked = 0;
  int unsigned              vectors_checked = 0;
  int unsigned              failed_blocks = 0;
  int unsigned              shift_blocks = 0;
  int unsigned              shift_found = 0;
  int unsigned              window_hits = 0;
  int unsigned              centre_at_limit = 0;
  int unsigned              border_blocks = 0;
  int unsigned              edge_frames = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR seed=%0d test=%s %s", seed, test, text);
    else if (errors == MAX_REPORTS + 1)
      $display("ERROR seed=%0d test=%s further errors not shown", seed, test);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED %0d errors, stopped at cycle %0d", errors, cycle);
      $fatal(1, "error limit reached");
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic logic [WORD_W-1:0] garbage_word();
    logic [WORD_W-1:0] word;
    for (int i = 0; i < WORD_W / 32; i++) word[32*i+:32] = $urandom();
    return word;
  endfunction

  // ===========================================================================
  // Line buffer
  // ===========================================================================

  typedef struct packed {
    logic                 valid;
    logic [LB_LINE_W-1:0] line;
    logic [LB_WORD_W-1:0] word;
  } lb_stage_t;

  lb_stage_t lb_stage;

  // Data is read one cycle after the take and shown the cycle after that, so
  // the unit samples it exactly LB_RD_LATENCY edges after the take.
  initial begin
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed * 3 + 1);
    lb_stage = '0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        lb_stage     <= '0;
        lb_rsp_valid <= 1'b0;
      end else begin
        if (lb_req_valid && lb_req_ready) begin
          if (lb_req.write) fail("line-buffer request with write set");
          if (int'(lb_req.line) >= LB_LINES) fail($sformatf("line-buffer line %0d", lb_req.line));
        end
        lb_stage.valid <= lb_req_valid && lb_req_ready;
        lb_stage.line  <= lb_req.line;
        lb_stage.word  <= lb_req.word;
        lb_rsp_valid   <= lb_stage.valid;
        if (lb_stage.valid && int'(lb_stage.line) < LB_LINES)
          lb_rsp_data <= lb_mem[lb_stage.line][lb_stage.word];
        else lb_rsp_data <= garbage_word();
      end
    end
  end

  function automatic bit line_busy(int line);
    int row = line_row[line];
    return row >= 0 && row_pending.exists(row) && row_pending[row] != 0;
  endfunction

  // block row into the next ring lines, once their previous blocks have left
  task automatic load_row(fine_frame frame, int by, int row, output int first_line);
    first_line = lineseq % LB_LINES;
    for (int j = 0; j < frame.block; j++) begin
      int line = (first_line + j) % LB_LINES;
      int y = by * frame.block + j;

      while (line_busy(line)) @(negedge clk);

      // lines past the frame and words past the last strip are never written
      for (int word = 0; word < frame.strips + 2 && word < LB_WORDS; word++) begin
        if (y < frame.height && word < frame.strips) begin
          for (int i = 0; i < STRIP_PIXELS; i++)
          lb_mem[line][word][PIXEL_W*i+:PIXEL_W] =
              PIXEL_W'(frame.current.at(word * STRIP_PIXELS + i, y));
        end else begin
          lb_mem[line][word] = garbage_word();
        end
      end
      line_row[line] = row;
    end
    lineseq += frame.block;
  endtask

  // ===========================================================================
  // Cache port 0
  // ===========================================================================

  typedef struct {
    longint     due;
    cache_rsp_t rsp;
  } cache_item_t;

  cache_item_t cache_q            [$];
  longint      cache_last_due = 0;

  // Handles of the blocks with reference 0 that the unit has taken, in
  // block order. A read carries the handle of the block being loaded, so it
  // matches the oldest entry or, once that block is loaded, the next one.
  handle_t     window_handle_q    [$];
  int unsigned next_handle = 0;

  function automatic void check_handle(cache_req_t req);
    if (window_handle_q.size() > 1 && req.handle == window_handle_q[1] &&
        req.handle != window_handle_q[0]) begin
      void'(window_handle_q.pop_front());
    end
    if (window_handle_q.size() == 0 || req.handle != window_handle_q[0]) begin
      fail($sformatf("cache read of ctx %0d at (%0d, %0d) with handle %0d, want %0d", req.ctx,
                     int'(req.x), int'(req.y), req.handle,
                     window_handle_q.size() == 0 ? -1 : int'(window_handle_q[0])));
    end
  endfunction

  function automatic int draw_latency();
    int roll = $urandom_range(0, 99);
    case (cache_latency)
      LATENCY_FAST: return $urandom_range(1, 2);
      LATENCY_SLOW: begin
        if (roll < 60) return $urandom_range(1, 8);
        if (roll < 85) return $urandom_range(10, 60);
        return $urandom_range(100, 400);
      end
      default: begin
        if (roll < 88) return $urandom_range(1, 6);
        if (roll < 98) return $urandom_range(8, 40);
        return $urandom_range(150, 400);
      end
    endcase
  endfunction

  function automatic cache_rsp_t cache_answer(cache_req_t req);
    cache_rsp_t rsp = '0;
    fine_frame  frame = frame_of[req.ctx];
    int         x = int'(req.x);
    int         y = int'(req.y);

    if (frame == null || !frame.ctx.ref_avail[0]) begin
      fail($sformatf("cache read of ctx %0d at (%0d, %0d) without reference 0", req.ctx, x, y));
      foreach (rsp.pixels[i]) rsp.pixels[i] = PIXEL_W'($urandom());
      return rsp;
    end

    rsp.line_outside = y < 0 || y >= frame.height;
    for (int i = 0; i < SEG_PIXELS; i++) begin
      int column = clamp(x + i, 0, frame.width - 1);
      int line = clamp(y, 0, frame.height - 1);
      rsp.outside[i] = x + i < 0 || x + i >= frame.width;
      rsp.poison[i] = frame.tile_failed(column, line);
      // the data of a failed burst is undefined
      rsp.pixels[i] = rsp.poison[i] ? PIXEL_W'($urandom()) :
          PIXEL_W'(frame.reference.at(column, line));
    end
    return rsp;
  endfunction

  // Answers come back in request order, each no earlier than its own
  // latency and at most one a cycle.
  initial begin
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed * 5 + 2);
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        cache_q.delete();
        cache_last_due = 0;
        cache_rsp_valid <= 1'b0;
      end else begin
        if (cache_req_valid && cache_req_ready) begin
          cache_item_t item;
          check_handle(cache_req);
          item.rsp = cache_answer(cache_req);
          item.due = cycle + draw_latency();
          if (item.due <= cache_last_due) item.due = cache_last_due + 1;
          cache_last_due = item.due;
          cache_q.push_back(item);
        end
        if (cache_q.size() != 0 && cache_q[0].due <= cycle + 1) begin
          cache_rsp_valid <= 1'b1;
          cache_rsp       <= cache_q[0].rsp;
          void'(cache_q.pop_front());
        end else begin
          cache_rsp_valid <= 1'b0;
          cache_rsp       <= cache_rsp_t'({4{garbage_word()}});
        end
      end
    end
  end

  // ===========================================================================
  // Ready signals
  // ===========================================================================

  initial begin
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed * 7 + 3);
    forever begin
      @(negedge clk);
      desc_out_ready  = chance(out_ready_percent);
      lb_req_ready    = chance(lb_ready_percent);
      cache_req_ready = chance(cache_ready_percent);
    end
  end

  // ===========================================================================
  // Output check
  // ===========================================================================

  function automatic string vec_text(vec_t vec);
    int x = int'(vec.x);
    int y = int'(vec.y);
    return $sformatf("(%0d, %0d)", x, y);
  endfunction

  `define TB_FINE_FIELD(field) \
    if (got.field !== want.field) \
      return $sformatf("%s expected 0x%0h got 0x%0h", `"field`", want.field, got.field);

  function automatic string first_wrong(desc_t want, desc_t got, bit check_vec, bit check_sad);
    `TB_FINE_FIELD(ctx)
    `TB_FINE_FIELD(rowseq)
    `TB_FINE_FIELD(lb_line)
    `TB_FINE_FIELD(dec_group)
    `TB_FINE_FIELD(bx)
    `TB_FINE_FIELD(by)
    `TB_FINE_FIELD(row_last)
    `TB_FINE_FIELD(frame_last)
    `TB_FINE_FIELD(block_sum)
    `TB_FINE_FIELD(coarse)
    `TB_FINE_FIELD(centre)
    `TB_FINE_FIELD(dev_valid)
    if (got.dev_sum !== want.dev_sum)
      return $sformatf("dev_sum expected %0d got %0d", want.dev_sum, got.dev_sum);
    `TB_FINE_FIELD(sad_valid)
    `TB_FINE_FIELD(failed)
    if (check_vec && got.vec[0] !== want.vec[0]) begin
      string want_text = vec_text(want.vec[0]);
      string got_text = vec_text(got.vec[0]);
      return $sformatf("vec[0] expected %s got %s (SAD %0d)", want_text, got_text, want.sad[0]);
    end
    if (check_sad && got.sad[0] !== want.sad[0])
      return $sformatf("sad[0] expected %0d got %0d", want.sad[0], got.sad[0]);
    for (int k = 1; k < NUM_REFS; k++) begin
      if (got.vec[k] !== want.vec[k] || got.sad[k] !== want.sad[k]) begin
        string want_text = vec_text(want.vec[k]);
        string got_text = vec_text(got.vec[k]);
        return $sformatf("index %0d expected vec %s sad %0d, got vec %s sad %0d", k, want_text,
                         want.sad[k], got_text, got.sad[k]);
      end
    end
    `TB_FINE_FIELD(vec_valid)
    `TB_FINE_FIELD(keep)
    `TB_FINE_FIELD(coarse_lost)
    `TB_FINE_FIELD(v1_lost)
    `TB_FINE_FIELD(posted)
    `TB_FINE_FIELD(handle)
    return "";
  endfunction

  `undef TB_FINE_FIELD

  function automatic void check_output(desc_t got);
    fine_expect expected;
    string      wrong;

    if (expect_q.size() == 0) begin
      fail($sformatf("output block (%0d, %0d) ctx %0d with no block pending", got.bx, got.by,
                     got.ctx));
      return;
    end
    expected = expect_q.pop_front();
    wrong = first_wrong(expected.want, got, expected.check_vec, expected.check_sad);
    if (wrong != "") begin
      string config_text = expected.frame.describe();
      string centre_text = vec_text(expected.want.centre);
      fail($sformatf("%s block (%0d, %0d) centre %s: %s", config_text, expected.want.bx,
                     expected.want.by, centre_text, wrong));
    end
    blocks_checked++;
    if (expected.check_vec && expected.check_sad) vectors_checked++;
    if (expected.want.failed[0] && expected.frame.ctx.ref_avail[0]) failed_blocks++;
    row_pending[expected.row]--;
    ctx_pending[expected.frame.ctx_index]--;
    out_time.push_back(cycle);
  endfunction

  bit    stalled = 1'b0;
  desc_t stalled_desc;

  always @(posedge clk) begin
    if (!rst_n) begin
      stalled <= 1'b0;
    end else begin
      if (stalled && (!desc_out_valid || desc_out !== stalled_desc))
        fail("o_desc dropped or changed while stalled");
      if (desc_out_valid && desc_out_ready) check_output(desc_out);
      stalled      <= desc_out_valid && !desc_out_ready;
      stalled_desc <= desc_out;
    end
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  longint idle = 0;

  always @(posedge clk) begin
    if (!rst_n || expect_q.size() == 0 || (desc_out_valid && desc_out_ready)) idle <= 0;
    else idle <= idle + 1;
    if (idle > WATCHDOG_CYCLES || cycle > MAX_CYCLES) begin
      $display("ERROR seed=%0d test=%s watchdog at cycle %0d: %0d blocks pending, %0d idle cycles",
               seed, test, cycle, expect_q.size(), idle);
      $display("TEST FAILED %0d errors", errors + 1);
      $fatal(1);
    end
  end

  // ===========================================================================
  // Frames and blocks
  // ===========================================================================

  function automatic ctx_t make_ctx(int width, int height, bit block16, int range, bit have_ref);
    ctx_t ctx = '0;
    int   refs = have_ref ? $urandom_range(1, NUM_REFS) : 0;

    ctx.valid            = 1'b1;
    ctx.frame            = FRAME_W'(frame_number++);
    ctx.cfg.width        = DIM_W'(width);
    ctx.cfg.height       = DIM_W'(height);
    ctx.cfg.depth        = depth_fixed >= 0 ? depth_e'(depth_fixed) : depth_e'($urandom_range(0, 3));
    ctx.cfg.block16      = block16;
    ctx.cfg.search_range = RANGE_W'(range);
    ctx.cfg.hist_depth   = 3'($urandom_range(1, 5));
    ctx.cfg.excl_mult    = 8'($urandom());
    ctx.cfg.cut_fraction = 8'($urandom());
    ctx.cfg.penalty      = 8'($urandom());
    ctx.cfg.weight       = 9'($urandom_range(0, 256));
    ctx.cfg.angles       = ANGLES_W'(angles_low == angles_high ? angles_low :
                                     $urandom_range(angles_low, angles_high));
    ctx.geom             = geom_of(ctx.cfg);
    ctx.slot             = SLOT_W'($urandom_range(0, NUM_SLOTS - 1));
    ctx.num_refs         = 3'(refs);
    ctx.ref_avail        = NUM_REFS'((1 << refs) - 1);
    foreach (ctx.ref_slot[k]) ctx.ref_slot[k] = SLOT_W'($urandom_range(0, NUM_SLOTS - 1));
    return ctx;
  endfunction

  task automatic drive_desc(desc_t desc);
    if (chance(gap_percent)) repeat ($urandom_range(1, 6)) @(negedge clk);
    desc_in_valid = 1'b1;
    desc_in       = desc;

    // an untaken descriptor stays on the port until the reset
    forever begin
      @(posedge clk);
      if (desc_in_ready) break;
      if (abort) return;
    end
    if (desc.posted[0]) window_handle_q.push_back(desc.handle[0]);
    @(negedge clk);
    desc_in_valid = 1'b0;
    desc_in       = desc_t'({8{garbage_word()}});
  endtask

  // One frame of blocks in block order. The incoming failed[0] is set from
  // a random block on to the end of the frame, as the coarse estimator does.
  task automatic play_frame(int width, int height, bit block16, int range, int content,
                            int centre_mode, bit have_ref, int fail_tiles, bit fail_in);
    int        ctx_index = next_ctx;
    ctx_t      ctx;
    fine_frame frame;
    int        fail_from;
    int        index = 0;

    next_ctx = (next_ctx + 1) % NUM_CTX;
    while (ctx_pending[ctx_index] != 0) @(negedge clk);

    ctx   = make_ctx(width, height, block16, range, have_ref);
    frame = new(ctx_index, ctx);
    frame.fill(content);
    frames_by_angles[frame.angles]++;
    frame.pick_all_centres(centre_mode);
    if (tie_percent != 0) ties_forced += frame.force_ties(tie_percent);
    if (fail_tiles != 0 && chance(edge_tile_percent) && frame.fail_edge_tile(2000)) edge_frames++;
    else frame.fail_tiles(fail_tiles);
    fail_from = (fail_in && have_ref) ? $urandom_range(0, frame.blocks_x * frame.blocks_y - 1) : -1;

    ctx_table[ctx_index] = ctx;
    frame_of[ctx_index] = frame;
    repeat (2) @(negedge clk);

    for (int by = 0; by < frame.blocks_y; by++) begin
      int row = row_count++;
      int first_line;

      if (abort) return;
      row_pending[row] = frame.blocks_x;
      load_row(frame, by, row, first_line);

      for (int bx = 0; bx < frame.blocks_x; bx++) begin
        desc_t      desc;
        fine_expect expected = new();
        bit         window_hit;

        if (abort) return;
        desc            = desc_t'({8{garbage_word()}});
        desc.ctx        = CTX_W'(ctx_index);
        desc.rowseq     = ROWSEQ_W'(row);
        desc.lb_line    = LB_LINE_W'(first_line);
        desc.bx         = BX_W'(bx);
        desc.by         = BY_W'(by);
        desc.row_last   = bx == frame.blocks_x - 1;
        desc.frame_last = desc.row_last && by == frame.blocks_y - 1;
        desc.block_sum  = SUM_W'(frame.block_sum(bx, by));
        desc.centre     = frame.centre_of[index];
        // The unit searches around the centre alone, so the coarse vector
        // is drawn apart from it.
        desc.coarse.x   = vec_comp_t'(int'($urandom_range(0, 2 * frame.coarse_limit)) -
                                      frame.coarse_limit);
        desc.coarse.y   = vec_comp_t'(int'($urandom_range(0, 2 * frame.coarse_limit)) -
                                      frame.coarse_limit);
        desc.failed[0]  = fail_from >= 0 && index >= fail_from;

        // as the coarse estimator writes them: a posted window with its
        // handle, and v1 lost with the band lines
        desc.posted      = NUM_REFS'(ctx.ref_avail[0]);
        desc.handle      = '0;
        // The lost flag is drawn from the block's place rather than the random
        // stream, so every seed plays the same frames as before.
        desc.coarse_lost = ctx.ref_avail[0] && ((index * 37 + row * 11) % 100 < lost_percent);
        desc.v1_lost     = desc.coarse_lost;
        if (ctx.ref_avail[0]) begin
          desc.handle[0] = handle_t'(next_handle);
          next_handle    = (next_handle + 1) % NUM_HANDLES;
        end

        expected.want   = frame.predict(desc, expected.check_vec, expected.check_sad, window_hit);
        if (ctx.ref_avail[0]) begin
          cov.sample_block(frame.angles, frame.offset, block16);
          offsets_seen[frame.angles][frame.offset<0?SIGN_NEGATIVE:frame.offset==0?SIGN_ZERO:SIGN_POSITIVE]++;
          if (expected.check_sad && expected.want.sad[0] > largest_sad)
            largest_sad = expected.want.sad[0];
        end
        // v1 is lost by the block's own band lines or its own fine window
        expected.want.v1_lost = desc.v1_lost || (ctx.ref_avail[0] && window_hit);
        expected.row    = row;
        expected.frame  = frame;

        if (window_hit) window_hits++;
        if (magnitude(int'(desc.centre.x)) == range || magnitude(int'(desc.centre.y)) == range)
          centre_at_limit++;
        if (!frame.interior(bx, by, desc.centre)) border_blocks++;

        if (content == CONTENT_SMOOTH && have_ref && frame.interior(bx, by, desc.centre)) begin
          shift_blocks++;
          if (int'(expected.want.vec[0].x) == frame.shift_x
              && int'(expected.want.vec[0].y) == frame.shift_y)
            shift_found++;
        end

        expect_q.push_back(expected);
        ctx_pending[ctx_index]++;
        drive_desc(desc);
        index++;
      end
    end
  endtask

  // frame with every setting drawn from the given limits
  task automatic play_random(int max_width, int max_height, int fail_percent, int noref_percent,
                             int fail_in_percent, int level_percent = 0);
    bit block16 = 1'($urandom_range(0, 1));
    int range = $urandom_range(MIN_RANGE, MAX_RANGE);
    int content;

    if (level_percent != 0 && chance(level_percent)) content = CONTENT_LEVEL;
    else case ($urandom_range(
        0, 9
    ))
      0: content = CONTENT_NOISE;
      1: content = CONTENT_FLAT;
      2: content = CONTENT_SMOOTH;
      3: content = CONTENT_DIAGONAL;
      default: content = CONTENT_MIXED;
    endcase
    play_frame($urandom_range(MIN_SIZE, max_width), $urandom_range(MIN_SIZE, max_height), block16,
               range, content, CENTRE_MIXED, !chance(noref_percent), chance(fail_percent
               ) ? $urandom_range(1, 4) : 0, chance(fail_in_percent));
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  task automatic apply_reset();
    @(negedge clk);
    desc_in_valid = 1'b0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    expect_q.delete();
    window_handle_q.delete();
    row_pending.delete();
    foreach (line_row[i]) line_row[i] = -1;
    foreach (ctx_pending[i]) ctx_pending[i] = 0;
    abort = 1'b0;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic wait_drained();
    while (expect_q.size() != 0) @(negedge clk);
  endtask

  task automatic measure_budget(string name, real limit);
    int  count = out_time.size();
    real figure;

    if (count < int'(WARMUP_BLOCKS) + 2) begin
      fail($sformatf("%s: %0d blocks out, too few to measure", name, count));
      return;
    end
    figure = real'(out_time[count-1] - out_time[WARMUP_BLOCKS]) / real'(count - 1 - WARMUP_BLOCKS);
    $display("RESULT %s %0.2f limit %0.1f", name, figure, limit);
    if (figure > limit)
      fail($sformatf("%s %0.2f cycles per block above %0.1f", name, figure, limit));
  endtask

  task automatic run_test();
    case (test)
      "smoke": begin
        play_frame(64, 64, 1'b1, 8, CONTENT_MIXED, CENTRE_MIXED, 1'b1, 0, 1'b0);
        play_frame(64, 64, 1'b0, 8, CONTENT_MIXED, CENTRE_MIXED, 1'b1, 0, 1'b0);
      end

      "random": begin
        out_ready_percent   = 70;
        lb_ready_percent    = 70;
        cache_ready_percent = 70;
        cache_latency       = LATENCY_RANDOM;
        gap_percent         = 20;
        repeat (8) play_random(160, 144, 30, 10, 10);
      end

      // every range at both block sizes
      "ranges": begin
        out_ready_percent   = 80;
        lb_ready_percent    = 80;
        cache_ready_percent = 80;
        cache_latency       = LATENCY_RANDOM;
        for (int range = MIN_RANGE; range <= MAX_RANGE; range++) begin
          for (int b = 0; b < 2; b++)
          play_frame($urandom_range(64, 90), $urandom_range(64, 80), 1'(b), range, CONTENT_MIXED,
                     CENTRE_MIXED, 1'b1, 0, 1'b0);
        end
      end

      // centres at -R, 0 and R, with ranges that are not a multiple of four
      "clamp": begin
        cache_latency = LATENCY_RANDOM;
        for (int n = 0; n < 8; n++) begin
          int range = (n < 4) ? 5 : 4 * $urandom_range(1, 3) + $urandom_range(1, 3);
          play_frame($urandom_range(64, 100), $urandom_range(64, 100), 1'(n % 2), range,
                     CONTENT_MIXED, CENTRE_EXTREME, 1'b1, 0, 1'b0);
        end
      end

      // sizes off the block grid, centres pointing off every border
      "borders": begin
        out_ready_percent = 80;
        cache_latency     = LATENCY_RANDOM;
        for (int n = 0; n < 8; n++) begin
          int width = 16 * $urandom_range(4, 9) + $urandom_range(1, 15);
          int height = 16 * $urandom_range(4, 7) + $urandom_range(1, 15);
          play_frame(width, height, 1'(n % 2), $urandom_range(MIN_RANGE, MAX_RANGE),
                     (n < 6) ? CONTENT_MIXED : CONTENT_NOISE, CENTRE_OUTWARD, 1'b1, 0, 1'b0);
        end
      end

      // equal costs, decided by length and then by raster order
      "flat": begin
        cache_latency = LATENCY_RANDOM;
        for (int n = 0; n < 12; n++) begin
          int content = (n < 4) ? CONTENT_FLAT : (n < 8) ? CONTENT_DIAGONAL : CONTENT_MIXED;
          play_frame($urandom_range(64, 100), $urandom_range(64, 100), 1'(n % 2), $urandom_range(
                     MIN_RANGE, MAX_RANGE), content, (n % 4 < 2) ? CENTRE_MIXED : CENTRE_SHIFT,
                     1'b1, 0, 1'b0);
        end
      end

      // known sub-pixel shifts of a smooth texture
      "shift": begin
        cache_latency = LATENCY_RANDOM;
        for (int n = 0; n < 8; n++)
        play_frame($urandom_range(80, 128), $urandom_range(80, 128), 1'(n % 2), $urandom_range(
                   MIN_RANGE, MAX_RANGE), CONTENT_SMOOTH, CENTRE_SHIFT, 1'b1, 0, 1'b0);
      end

      // small frames back to back, so that contexts meet in the unit
      "contexts": begin
        for (int n = 0; n < 16; n++)
        play_frame(64, 64, 1'($urandom_range(0, 1)), $urandom_range(MIN_RANGE, MAX_RANGE),
                   CONTENT_MIXED, CENTRE_MIXED, !chance(20), 0, 1'b0);
      end

      "backpressure": begin
        out_ready_percent   = 25;
        lb_ready_percent    = 60;
        cache_ready_percent = 60;
        cache_latency       = LATENCY_RANDOM;
        repeat (6) play_random(128, 112, 20, 10, 10);
      end

      "latency": begin
        lb_ready_percent    = 50;
        cache_ready_percent = 50;
        cache_latency       = LATENCY_SLOW;
        gap_percent         = 10;
        repeat (6) play_random(128, 112, 0, 0, 0);
      end

      // Failed tiles in every other frame, so the sticky flag must clear at
      // the next frame. The poisoned frames use centres of -R, 0 and R at
      // ranges that bring the right or bottom window edge onto the tile
      // grid.
      "poison": begin
        int edge_ranges[6] = '{5, 6, 10, 11, 13, 14};
        out_ready_percent   = 80;
        cache_ready_percent = 80;
        cache_latency       = LATENCY_RANDOM;
        edge_tile_percent   = 90;
        for (int n = 0; n < 16; n++) begin
          bit poisoned = n % 2 == 0;
          int range = $urandom_range(MIN_RANGE, MAX_RANGE);
          if (poisoned) range = edge_ranges[$urandom_range(0, 5)];
          play_frame($urandom_range(64, 128), $urandom_range(64, 128), 1'(n / 2 % 2), range,
                     CONTENT_MIXED, poisoned ? CENTRE_EXTREME : CENTRE_MIXED, 1'b1,
                     poisoned ? $urandom_range(1, 3) : 0, n % 4 == 2);
        end
      end

      // frames without reference 0 between frames with it
      "noref": begin
        cache_latency = LATENCY_RANDOM;
        for (int n = 0; n < 8; n++)
        play_frame($urandom_range(64, 100), $urandom_range(64, 100), 1'(n / 2 % 2),
                   $urandom_range(MIN_RANGE, MAX_RANGE), CONTENT_MIXED, CENTRE_MIXED, n % 2 == 1,
                   (n % 4 == 1) ? 2 : 0, 1'b0);
      end

      // a reset with blocks in the unit, then more frames
      "reset": begin
        out_ready_percent   = 70;
        cache_ready_percent = 70;
        cache_latency       = LATENCY_RANDOM;
        repeat (2) play_random(96, 96, 30, 0, 0);
        for (int n = 0; n < 3; n++) begin
          fork
            play_random(128, 128, 30, 0, 0);
            begin
              repeat ($urandom_range(300, 3000)) @(negedge clk);
              abort = 1'b1;
            end
          join
          apply_reset();
          play_random(96, 96, 30, 0, 0);
        end
      end

      "budget_b8": begin
        play_frame(256, 256, 1'b0, MAX_RANGE, CONTENT_MIXED, CENTRE_MIXED, 1'b1, 0, 1'b0);
        play_frame(256, 64, 1'b0, 9, CONTENT_MIXED, CENTRE_MIXED, 1'b1, 0, 1'b0);
        wait_drained();
        measure_budget("fine_cycles_per_block_b8", BUDGET_B8);
      end

      "budget_b16": begin
        play_frame(512, 256, 1'b1, MAX_RANGE, CONTENT_MIXED, CENTRE_MIXED, 1'b1, 0, 1'b0);
        play_frame(512, 64, 1'b1, 9, CONTENT_MIXED, CENTRE_MIXED, 1'b1, 0, 1'b0);
        wait_drained();
        measure_budget("fine_cycles_per_block_b16", BUDGET_B16);
      end

      // level-compensated search at K >= 2, against the same frames at K = 1
      "level": begin
        angles_low          = 2;
        angles_high         = MAX_ANGLES;
        out_ready_percent   = 80;
        cache_ready_percent = 80;
        cache_latency       = LATENCY_RANDOM;
        gap_percent         = 10;
        need_offsets        = 40;
        tie_percent         = 30;
        for (int frame = 0; frame < 8; frame++) begin
          angles_low  = 2 + frame % 4;
          angles_high = angles_low;
          play_random(128, 112, 10, 0, 0, 70);
        end
      end

      "level_k1": begin
        out_ready_percent = 80;
        need_offsets      = 0;
        repeat (4) play_random(128, 112, 10, 0, 0, 100);
      end

      "level_mixed": begin
        angles_low          = 1;
        angles_high         = MAX_ANGLES;
        out_ready_percent   = 70;
        lb_ready_percent    = 70;
        cache_ready_percent = 70;
        cache_latency       = LATENCY_RANDOM;
        gap_percent         = 20;
        tie_percent         = 20;
        repeat (10) play_random(160, 144, 30, 10, 10, 40);
      end

      // full-scale samples at 16x16 and 16-bit depth, where the SAD is widest
      "level_extreme": begin
        angles_low  = 2;
        angles_high = MAX_ANGLES;
        depth_fixed = int'(DEPTH_16);
        need_sad    = 1 << 22;
        tie_percent = 30;
        repeat (2) play_frame(96, 80, 1'b1, $urandom_range(MIN_RANGE, MAX_RANGE), CONTENT_EXTREME,
                              CENTRE_MIXED, 1'b1, 0, 1'b0);
        repeat (2) play_frame(96, 80, 1'b1, $urandom_range(MIN_RANGE, MAX_RANGE), CONTENT_LEVEL,
                              CENTRE_SHIFT, 1'b1, 0, 1'b0);
        angles_low  = 1;
        angles_high = 1;
        play_frame(96, 80, 1'b1, $urandom_range(MIN_RANGE, MAX_RANGE), CONTENT_EXTREME,
                   CENTRE_MIXED, 1'b1, 0, 1'b0);
      end

      default: begin
        $display("ERROR unknown test %s", test);
        $display("TEST FAILED");
        $fatal(1);
      end
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    ctx_table = '0;
    desc_in   = '0;
    foreach (offsets_seen[k, sign]) offsets_seen[k][sign] = 0;
    foreach (frames_by_angles[k]) frames_by_angles[k] = 0;
    foreach (line_row[i]) line_row[i] = -1;
    foreach (ctx_pending[i]) ctx_pending[i] = 0;
    foreach (lb_mem[l, w]) lb_mem[l][w] = garbage_word();
    lineseq = $urandom_range(0, LB_LINES - 1);

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    run_test();
    wait_drained();
    repeat (DRAIN_CYCLES) @(negedge clk);

    $display("blocks checked %0d, vectors compared %0d, failed[0] expected %0d", blocks_checked,
             vectors_checked, failed_blocks);
    $display(
        "blocks sent with a failed window %0d, a centre at the range %0d, a window past the frame %0d",
        window_hits, centre_at_limit, border_blocks);
    $display("frames with a failed tile at a window edge %0d", edge_frames);
    if (test == "shift") begin
      $display("RESULT fine_shift_found %0d of %0d", shift_found, shift_blocks);
      if (shift_blocks == 0 || shift_found * 50 < shift_blocks * 49)
        fail("reference search missed the known shift in over 2% of the blocks");
    end
    if (blocks_checked == 0) fail("no block checked");
    for (int k = 1; k <= MAX_ANGLES; k++)
      if (frames_by_angles[k] != 0)
        $display("K=%0d: %0d frames, level offsets negative %0d zero %0d positive %0d", k,
                 frames_by_angles[k], offsets_seen[k][0], offsets_seen[k][1], offsets_seen[k][2]);
    $display("largest SAD_0 compared %0d, blocks moved onto a rounding tie %0d", largest_sad,
             ties_forced);
    if (need_offsets != 0) begin
      int unsigned negative = 0;
      int unsigned positive = 0;
      for (int k = 2; k <= MAX_ANGLES; k++) begin
        negative += offsets_seen[k][SIGN_NEGATIVE];
        positive += offsets_seen[k][SIGN_POSITIVE];
        if (frames_by_angles[k] == 0) fail($sformatf("goal not reached: no frame at K = %0d", k));
      end
      if (negative < need_offsets || positive < need_offsets)
        fail($sformatf("goal not reached: %0d negative and %0d positive offsets, %0d needed",
                       negative, positive, need_offsets));
    end
    if (largest_sad < need_sad)
      fail($sformatf("goal not reached: largest SAD_0 %0d, %0d needed", largest_sad, need_sad));
    for (int k = 1; k <= MAX_ANGLES; k++)
      for (int sign = 0; sign < 3; sign++)
        if (k == 1 && sign != SIGN_ZERO && offsets_seen[k][sign] != 0)
          fail("testbench: a level offset at K = 1");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
