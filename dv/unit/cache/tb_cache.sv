// =============================================================================
// tb_cache.sv : window, handle and refill testbench for the tile cache
// =============================================================================

interface cache_bus (
    input logic clk
);
  import vtnr_pkg::*;

  logic                               rst_n;
  ctx_t         [  NUM_CTX-1:0]       ctx_table;
  slot_commit_t [NUM_SLOTS-1:0]       slot_commit;
  logic                               slot_alloc_valid;
  logic         [   SLOT_W-1:0]       slot_alloc;
  logic         [ NUM_REFS-1:0]       post_valid;
  logic         [ NUM_REFS-1:0]       post_ready;
  cache_post_t  [ NUM_REFS-1:0]       post;
  handle_t      [ NUM_REFS-1:0]       post_handle;
  logic         [1:0][NUM_REFS-1:0]   req_valid;  // 0 estimator, 1 warp
  logic         [1:0][NUM_REFS-1:0]   req_ready;
  cache_req_t   [1:0][NUM_REFS-1:0]   req;
  logic         [1:0][NUM_REFS-1:0]   rsp_valid;
  cache_rsp_t   [1:0][NUM_REFS-1:0]   rsp;
  logic         [ NUM_REFS-1:0]       release_valid;
  logic         [ NUM_REFS-1:0]       release_ready;
  handle_t      [ NUM_REFS-1:0]       release_handle;
  logic         [ NUM_REFS-1:0]       rd_req_valid;
  logic         [ NUM_REFS-1:0]       rd_req_ready;
  dma_rd_req_t  [ NUM_REFS-1:0]       rd_req;
  logic         [ NUM_REFS-1:0]       rd_valid;
  logic         [   WORD_W-1:0]       rd_data;
  logic                               rd_last;
  logic                               rd_err;
endinterface

module tb_cache;
  import vtnr_pkg::*;

  localparam int PORTS = 2;
  localparam int EST = 0;
  localparam int WARP = 1;
  localparam int BANK_SLOTS = CACHE_TILES / CACHE_BANKS;
  localparam int WATCHDOG = 20000;
  localparam int MAX_ERRORS = 1000;
  localparam int POST_STALL_LIMIT = 64;
  localparam int READY_LIMIT = 24;  // cycles at the port head, refill beats not counted
  localparam int WALK_SLACK = 3;  // cycles past one a tile at the end of a walk
  localparam int BEAT_HISTORY = 16384;
  localparam int FIRST_FRAME = NUM_REFS;  // frames 0 to 3 are written before reset ends

  // ===========================================================================
  // Clock, bus and DUT
  // ===========================================================================

  logic clk = 1'b0;
  always #5 clk = ~clk;

  cache_bus bus (.clk(clk));

  vtnr_cache u_cache (
      .i_clk             (clk),
      .i_rst_n           (bus.rst_n),
      .i_ctx_table       (bus.ctx_table),
      .i_slot_commit     (bus.slot_commit),
      .i_slot_alloc_valid(bus.slot_alloc_valid),
      .i_slot_alloc      (bus.slot_alloc),
      .i_post_valid      (bus.post_valid),
      .o_post_ready      (bus.post_ready),
      .i_post            (bus.post),
      .o_post_handle     (bus.post_handle),
      .i_est_req_valid   (bus.req_valid[EST]),
      .o_est_req_ready   (bus.req_ready[EST]),
      .i_est_req         (bus.req[EST]),
      .o_est_rsp_valid   (bus.rsp_valid[EST]),
      .o_est_rsp         (bus.rsp[EST]),
      .i_warp_req_valid  (bus.req_valid[WARP]),
      .o_warp_req_ready  (bus.req_ready[WARP]),
      .i_warp_req        (bus.req[WARP]),
      .o_warp_rsp_valid  (bus.rsp_valid[WARP]),
      .o_warp_rsp        (bus.rsp[WARP]),
      .i_release_valid   (bus.release_valid),
      .o_release_ready   (bus.release_ready),
      .i_release_handle  (bus.release_handle),
      .o_rd_req_valid    (bus.rd_req_valid),
      .i_rd_req_ready    (bus.rd_req_ready),
      .o_rd_req          (bus.rd_req),
      .i_rd_valid        (bus.rd_valid),
      .i_rd_data         (bus.rd_data),
      .i_rd_last         (bus.rd_last),
      .i_rd_err          (bus.rd_err)
  );

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  class Rng;
    logic [63:0] state;

    function new(longint unsigned seed);
      state = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'h0123_4567_89AB_CDEF;
      if (state == 0) state = 64'd1;
    endfunction

    function logic [63:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % 64'(high - low + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] z;
    z = value;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // ===========================================================================
  // Records
  // ===========================================================================

  typedef class ReadOp;

  class Window;
    int          cache;
    int          handle;
    int          frame;
    int          ctx;
    int          slot;
    int          gen;
    bit          fine;
    int          x0;
    int          y0;
    int          width;
    int          height;
    int          strip0;
    int          strip1;
    int          trow0;
    int          trow1;
    longint      posted;
    longint      released;
    longint      walked;  // latest end of its walk
    int          reads_total;
    int          reads_done;
    ReadOp       answered[$];
    bit          safe;
    int          border;  // 0 inside, then the first border crossed: left, right, top, bottom
  endclass

  class ReadOp;
    Window  win;
    int     port;
    int     x;
    int     y;
    longint offered;
    longint accepted;
    longint responded;
    longint port_free;  // previous response of the port
    longint beats_end;  // refill beats into the cache up to the response
    string  note;  // the other port's oldest read when this one was answered late
  endclass

  class Burst;
    int          cache;
    longint      addr;
    int          slot;
    int          gen;
    int          strip;
    int          trow;
    bit          err;
    logic [7:0]  err_beats;
    longint      due;
    int          beat;
  endclass

  // ===========================================================================
  // Coverage
  // ===========================================================================

  class Coverage;
    int kind;  // 0 hit, 1 pending hit, 2 miss
    int port;
    int poison;  // 0 none, 1 burst, 2 slot row, 3 both
    bit stall_pending;
    int outside;  // 0 inside, 1 columns outside, 2 line outside
    int post_event;  // 0 taken at once, 1 table full, 2 slots exhausted, 3 other wait
    bit fine;
    int border;
    bit commit_wait;
    bit refill_err;
    bit refetch;

    covergroup cg_read;
      cp_kind: coverpoint kind {bins hit = {0}; bins pending_hit = {1}; bins miss = {2};}
      cp_port: coverpoint port {bins est = {0}; bins warp = {1};}
      cp_poison: coverpoint poison {bins none = {0}; bins burst = {1}; bins slot_row = {2};
                                    bins both = {3};}
      cp_stall: coverpoint stall_pending {bins no_stall = {0}; bins stall_on_pending = {1};}
      cp_outside: coverpoint outside {bins in_frame = {0}; bins columns = {1}; bins line = {2};}
      x_kind_port: cross cp_kind, cp_port;
    endgroup

    covergroup cg_post;
      cp_event: coverpoint post_event {bins at_once = {0}; bins table_full = {1};
                                       bins slots_exhausted = {2}; bins other_wait = {3};}
      cp_fine: coverpoint fine {bins composer = {0}; bins fine = {1};}
      cp_border: coverpoint border {bins in_frame = {0}; bins left = {1}; bins right = {2};
                                    bins top = {3}; bins bottom = {4};}
    endgroup

    covergroup cg_refill;
      cp_commit_wait: coverpoint commit_wait {bins ready = {0}; bins waited = {1};}
      cp_err: coverpoint refill_err {bins ok = {0}; bins error = {1};}
      cp_refetch: coverpoint refetch {bins first = {0}; bins again = {1};}
    endgroup

    function new();
      cg_read   = new();
      cg_post   = new();
      cg_refill = new();
    endfunction
  endclass

  // ===========================================================================
  // Environment
  // ===========================================================================

  class Env;
    virtual cache_bus vif;
    Rng               rng;
    Coverage          cov;

    // configuration
    string            mode;
    int unsigned      seed;
    int               width;
    int               height;
    int               block;
    int               strips;
    int               height_pad;
    int               blocks_x;
    int               blocks_y;
    int               num_frames;
    int               windows_min;
    int               windows_max;
    int               reads_min;
    int               reads_max;
    int               latency;
    int               jitter;
    int               rd_ready_pct;
    int               beat_pct;
    int               req_pct;
    int               post_pct;
    int               release_pct;
    int               row_period_min;
    int               row_period_max;
    int               err_permille;
    int               fail_pct;
    bit               off_border_only;
    bit               release_late;
    bit               random_positions;
    bit               post_stall_check;
    cfg_t             cfg;
    geom_t            geom;
    longint           slot_base[NUM_SLOTS];

    // Two register sets, taken in turn every switch_period frames, each with
    // its own size, block size and slot bases. The history restarts at every
    // change. The geometry above is the one in use.
    int               switch_period;  // 0 for one register set
    int               su_width[2];
    int               su_height[2];
    int               su_block[2];
    cfg_t             su_cfg[2];
    longint           su_base[2][NUM_SLOTS];

    // time and outcome
    longint           debug_from;
    longint           debug_to;
    longint           cycle;
    longint           last_progress;
    int               errors;
    bit               finished;
    int               drain;

    // frames, indexed by frame number
    int               frame_total;
    bit               f_alloc[];
    bit               f_started[];
    bit               f_done[];
    int               f_posts_left[];  // frame * NUM_REFS + cache
    int               f_posted[];
    int               f_live[];
    int               f_block_next[];
    int               f_fail_row[];  // -1 none
    bit               f_fail_late[];
    int               f_row_period[];
    int               next_alloc;

    // slots
    int               s_gen[NUM_SLOTS];
    int               s_rows[NUM_SLOTS];
    bit               s_failed[NUM_SLOTS];
    int               s_fail_row[NUM_SLOTS];
    longint           s_fail_cycle[NUM_SLOTS];
    bit               s_fail_late[NUM_SLOTS];
    int               s_timer[NUM_SLOTS];
    int               s_noise[NUM_SLOTS];
    int               s_max_row[NUM_REFS][NUM_SLOTS];  // highest posted block row this frame
    ctx_t             ctx_table[NUM_CTX];
    int               alloc_slot;  // -1 when no allocation this cycle

    // windows, reads and releases
    Window            live[NUM_REFS][$];
    Window            gone[NUM_REFS][$];  // released in the last cycles
    int               next_handle[NUM_REFS];
    Window            post_cur[NUM_REFS];
    longint           post_wait_start[NUM_REFS];
    bit               post_saw_full[NUM_REFS];
    bit               post_saw_exhaust[NUM_REFS];
    int               post_unexplained[NUM_REFS];
    ReadOp            pending[PORTS][NUM_REFS][$];
    ReadOp            inflight[PORTS][NUM_REFS][$];
    ReadOp            req_cur[PORTS][NUM_REFS];
    Window            rel_cur[NUM_REFS];
    longint           idle_since[NUM_REFS];

    // refills
    Burst             dma_q[NUM_REFS][$];
    int               dma_outstanding;
    int               beat_cache;  // -1 when no beat is driven
    dma_rd_req_t      rd_req_last[NUM_REFS];
    bit               rd_req_wait[NUM_REFS];
    longint           tile_issue[longint];
    longint           tile_done[longint];
    int               tile_refills[longint];
    bit               tile_posted[longint];
    bit               tile_early[longint];  // posted before its row was committed

    // counts
    int               n_posts;
    int               n_reads;
    int               n_checked_pixels;
    int               n_releases;
    int               n_refills;
    int               n_allocs;
    int               n_hit;
    int               n_pending_hit;
    int               n_miss;
    int               n_poison_burst;
    int               n_poison_slot;
    int               n_table_full;
    int               n_exhausted;
    int               n_stall_pending;
    int               n_commit_wait;
    int               n_either;
    int               n_port_alone;
    int               n_timed;
    int               max_ready_wait;
    longint           beats_total[NUM_REFS];
    longint           last_rsp[PORTS][NUM_REFS];
    longint           beat_history[NUM_REFS][BEAT_HISTORY];
    longint           walk_end[NUM_REFS];  // walk bound of the last window released

    // running counts per cache for the report of a late read
    longint           n_post_held[NUM_REFS];
    longint           n_release_taken[NUM_REFS];
    longint           n_refill_taken[NUM_REFS];
    longint           n_answers[PORTS][NUM_REFS];
    longint           event_history[NUM_REFS][BEAT_HISTORY][5];

    function new(virtual cache_bus bus);
      vif    = bus;
      cov    = new();
      errors = 0;
    endfunction

    function void fail(string what);
      errors++;
      if (errors <= 20) $display("ERROR mode %s seed %0d cycle %0d: %s", mode, seed, cycle, what);
      if (errors >= MAX_ERRORS) begin
        $display("TEST FAILED %0d errors, stopped at cycle %0d", errors, cycle);
        $fatal(1, "error limit reached");
      end
    endfunction

    // =========================================================================
    // Configuration
    // =========================================================================

    function void configure();
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("mode=%s", mode)) mode = "random";
      rng = new(seed);
      if (!$value$plusargs("block=%d", block)) block = rng.chance(50) ? 16 : 8;

      width            = rng.range(64, 320);
      height           = rng.range(64, 240);
      num_frames       = 14;
      windows_min      = 24;
      windows_max      = 48;
      reads_min        = 1;
      reads_max        = 6;
      latency          = 200;
      jitter           = 40;
      rd_ready_pct     = 80;
      beat_pct         = 85;
      req_pct          = 60;
      post_pct         = 50;
      release_pct      = 50;
      row_period_min   = 300;
      row_period_max   = 900;
      err_permille     = 0;
      fail_pct         = 0;
      off_border_only  = 1'b0;
      release_late     = 1'b0;
      random_positions = 1'b0;
      post_stall_check = 1'b1;

      case (mode)
        "random": ;
        "resize": num_frames = 24;
        "stall": begin
          latency      = 400;
          jitter       = 200;
          rd_ready_pct = 20;
          beat_pct     = 30;
          req_pct      = 25;
          post_pct     = 25;
          release_pct  = 20;
          num_frames   = 8;
          windows_min  = 16;
          windows_max  = 32;
        end
        "edges": begin
          width           = rng.range(64, 100);
          height          = rng.range(64, 100);
          off_border_only = 1'b1;
        end
        "pressure": begin
          width          = rng.range(480, 640);
          height         = rng.range(160, 240);
          num_frames     = 6;
          windows_min    = 70;
          windows_max    = 90;
          reads_min      = 1;
          reads_max      = 3;
          release_late   = 1'b1;
          random_positions = 1'b1;
          req_pct        = 80;
          post_pct       = 90;
        end
        "errors": begin
          err_permille = 150;
          fail_pct     = 60;
        end
        "reuse": begin
          width          = rng.range(64, 80);
          height         = rng.range(64, 72);
          num_frames     = 24;
          windows_min    = 16;
          windows_max    = 24;
          row_period_min = 20;
          row_period_max = 80;
        end
        "soak": begin
          width        = rng.range(64, 400);
          height       = rng.range(64, 240);
          num_frames   = 60;
          windows_min  = 24;
          windows_max  = 64;
          err_permille = 30;
          fail_pct     = 25;
        end
        default: fail($sformatf("unknown mode %s", mode));
      endcase
      void'($value$plusargs("latency=%d", latency));
      void'($value$plusargs("frames=%d", num_frames));
      void'($value$plusargs("width=%d", width));
      void'($value$plusargs("height=%d", height));
      if ($test$plusargs("no_post_stall_check")) post_stall_check = 1'b0;
      if (!$value$plusargs("debug_from=%d", debug_from)) debug_from = -1;
      if (!$value$plusargs("debug_to=%d", debug_to)) debug_to = debug_from + 1000;

      switch_period = 0;
      if (mode == "resize") switch_period = 5;
      if (mode == "soak") switch_period = num_frames / 2;
      for (int su = 0; su < 2; su++) begin
        if (su == 1) begin
          width  = rng.range(64, 320);
          height = rng.range(64, 240);
          if (mode == "resize") block = 24 - block;
        end
        make_setup(su);
      end
      frame_total = FIRST_FRAME + num_frames;
      use_setup(0);
      make_frames();
    endfunction

    function void make_setup(int su);
      int order[NUM_SLOTS];
      longint page;

      cfg              = '0;
      cfg.width        = DIM_W'(width);
      cfg.height       = DIM_W'(height);
      cfg.depth        = DEPTH_16;
      cfg.block16      = (block == 16);
      cfg.search_range = RANGE_W'(16);
      cfg.hist_depth   = 3'd5;
      cfg.excl_mult    = 8'd48;
      cfg.cut_fraction = 8'd128;
      cfg.weight       = 9'd256;
      geom             = geom_of(cfg);

      // slots in a shuffled order with gaps between them
      page = (64'h0_0123_4000 >> PAGE_BITS) + longint'(su * 3);
      for (int s = 0; s < NUM_SLOTS; s++) order[s] = s;
      for (int s = NUM_SLOTS - 1; s > 0; s--) begin
        int j;
        int t;
        j        = rng.range(0, s);
        t        = order[s];
        order[s] = order[j];
        order[j] = t;
      end
      for (int i = 0; i < NUM_SLOTS; i++) begin
        cfg.slot_base[order[i]] = PAGE_W'(page);
        su_base[su][order[i]]   = page << PAGE_BITS;
        page                    = page + longint'(geom.slot_pages) + longint'(rng.range(0, 3));
      end
      su_width[su]  = width;
      su_height[su] = height;
      su_block[su]  = block;
      su_cfg[su]    = cfg;
    endfunction

    function int setup_of(int frame);
      if (switch_period == 0 || frame < FIRST_FRAME) return 0;
      return ((frame - FIRST_FRAME) / switch_period) % 2;
    endfunction

    function int setup_first(int frame);
      if (switch_period == 0 || frame < FIRST_FRAME + switch_period) return 0;
      return FIRST_FRAME + (frame - FIRST_FRAME) / switch_period * switch_period;
    endfunction

    function void use_setup(int su);
      width      = su_width[su];
      height     = su_height[su];
      block      = su_block[su];
      cfg        = su_cfg[su];
      geom       = geom_of(cfg);
      strips     = (width + 15) / 16;
      height_pad = (height + 15) / 16 * 16;
      blocks_x   = (width + block - 1) / block;
      blocks_y   = (height + block - 1) / block;
      for (int s = 0; s < NUM_SLOTS; s++) slot_base[s] = su_base[su][s];
    endfunction

    function int rows_of(int gen);
      return (su_height[setup_of(gen)] + su_block[setup_of(gen)] - 1) / su_block[setup_of(gen)];
    endfunction

    function void make_frames();
      f_alloc      = new[frame_total];
      f_started    = new[frame_total];
      f_done       = new[frame_total];
      f_posts_left = new[frame_total * NUM_REFS];
      f_posted     = new[frame_total * NUM_REFS];
      f_live       = new[frame_total];
      f_block_next = new[frame_total * NUM_REFS];
      f_fail_row   = new[frame_total];
      f_fail_late  = new[frame_total];
      f_row_period = new[frame_total];
      for (int f = 0; f < frame_total; f++) begin
        use_setup(setup_of(f));
        f_alloc[f]      = (f < FIRST_FRAME);
        f_started[f]    = (f < FIRST_FRAME);
        f_done[f]       = (f < FIRST_FRAME);
        f_live[f]       = 0;
        f_fail_row[f]   = -1;
        f_fail_late[f]  = 1'b0;
        f_row_period[f] = rng.range(row_period_min, row_period_max);
        if (rng.chance(fail_pct)) begin
          f_fail_row[f]  = rng.range(0, blocks_y - 1);
          f_fail_late[f] = (f >= FIRST_FRAME) && rng.chance(50);
        end
        for (int k = 0; k < NUM_REFS; k++) begin
          f_posts_left[f*NUM_REFS+k] = (f < FIRST_FRAME || f - 1 - k < setup_first(f)) ? 0 :
              rng.range(windows_min, windows_max);
          f_posted[f*NUM_REFS+k]     = 0;
          f_block_next[f*NUM_REFS+k] = rng.range(0, blocks_x * blocks_y - 1);
        end
      end
      next_alloc = FIRST_FRAME;
      use_setup(0);

      for (int c = 0; c < NUM_CTX; c++) ctx_table[c] = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        s_gen[s]        = -1;
        s_rows[s]       = 0;
        s_failed[s]     = 1'b0;
        s_fail_row[s]   = 0;
        s_fail_cycle[s] = 0;
        s_fail_late[s]  = 1'b0;
        s_timer[s]      = 0;
        s_noise[s]      = rng.range(0, blocks_y);
        for (int k = 0; k < NUM_REFS; k++) s_max_row[k][s] = -1;
      end
      for (int f = 0; f < FIRST_FRAME; f++) begin
        s_gen[f]  = f;
        s_rows[f] = blocks_y;
        if (f_fail_row[f] >= 0) begin
          s_failed[f]   = 1'b1;
          s_fail_row[f] = f_fail_row[f];
        end
      end
      for (int f = 0; f < FIRST_FRAME; f++) ctx_table[f%NUM_CTX] = ctx_of(f);

      for (int k = 0; k < NUM_REFS; k++) begin
        next_handle[k]      = 0;
        post_cur[k]         = null;
        rel_cur[k]          = null;
        post_unexplained[k] = 0;
        idle_since[k]       = 0;
        rd_req_wait[k]      = 1'b0;
        beats_total[k]      = 0;
        for (int p = 0; p < PORTS; p++) last_rsp[p][k] = 0;
        walk_end[k] = 0;
        for (int i = 0; i < BEAT_HISTORY; i++) beat_history[k][i] = 0;
        for (int p = 0; p < PORTS; p++) req_cur[p][k] = null;
      end
      beat_cache      = -1;
      alloc_slot      = -1;
      dma_outstanding = 0;
      cycle           = 0;
      last_progress   = 0;
      finished        = 1'b0;
      drain           = 0;

      $display("CONFIG mode %s seed %0d size %0dx%0d B %0d frames %0d latency %0d err %0d/1000 fail %0d%%",
               mode, seed, width, height, block, num_frames, latency, err_permille, fail_pct);
      if (switch_period > 0)
        $display("CONFIG every %0d frames switches to and from size %0dx%0d B %0d", switch_period,
                 su_width[1], su_height[1], su_block[1]);
    endfunction

    function ctx_t ctx_of(int frame);
      ctx_t ctx;
      ctx          = '0;
      ctx.valid    = 1'b1;
      ctx.frame    = FRAME_W'(frame);
      ctx.cfg      = su_cfg[setup_of(frame)];
      ctx.geom     = geom_of(ctx.cfg);
      ctx.slot     = SLOT_W'(frame % NUM_SLOTS);
      ctx.num_refs = 3'((frame - setup_first(frame) < NUM_REFS) ? frame - setup_first(frame) : NUM_REFS);
      for (int k = 0; k < NUM_REFS; k++) begin
        ctx.ref_avail[k] = (frame - 1 - k >= setup_first(frame));
        ctx.ref_slot[k]  = SLOT_W'(ctx.ref_avail[k] ? (frame - 1 - k) % NUM_SLOTS : 0);
      end
      return ctx;
    endfunction

    // =========================================================================
    // Reference frames in DRAM
    // =========================================================================

    function logic [PIXEL_W-1:0] pixel(int gen, int x, int y);
      logic [63:0] h;
      h = mix64(64'(seed) * 64'h1000_0001 ^ (64'(gen) << 40) ^ (64'(x) << 20) ^ 64'(y));
      return h[PIXEL_W-1:0];
    endfunction

    // content of strip line (x, y) of the frame region, as the write-out stores it
    function logic [PIXEL_W-1:0] stored(int gen, int x, int y);
      use_setup(setup_of(gen));
      if (y >= blocks_y * block) return PIXEL_W'(mix64(64'hDEAD ^ (64'(gen) << 32) ^ 64'(x * 4096 + y)));
      return pixel(gen, (x > width - 1) ? width - 1 : x, (y > height - 1) ? height - 1 : y);
    endfunction

    function bit burst_error(int gen, int strip, int trow);
      logic [63:0] h;
      if (err_permille == 0) return 1'b0;
      h = mix64(64'(seed) * 64'h7777 ^ (64'(gen) << 36) ^ (64'(strip) << 16) ^ 64'(trow) ^ 64'h5A5A_0000_0000_0000);
      return int'(h % 1000) < err_permille;
    endfunction

    function longint tile_key(int cache, int gen, int strip, int trow);
      return (longint'(cache) << 56) | (longint'(gen) << 32) | (longint'(strip) << 16) | longint'(trow);
    endfunction

    function int tile_block_row(int gen, int trow);
      return trow * TILE_LINES / su_block[setup_of(gen)];
    endfunction

    // =========================================================================
    // Frames and slots
    // =========================================================================

    // A release is applied over the cycles after it is taken, so a slot is
    // allocated only once its windows have been released for 40 cycles.
    function bit slot_busy(int slot);
      for (int k = 0; k < NUM_REFS; k++) begin
        foreach (live[k][i]) if (live[k][i].slot == slot) return 1'b1;
        foreach (gone[k][i]) if (gone[k][i].slot == slot) return 1'b1;
        if (post_cur[k] != null && post_cur[k].slot == slot) return 1'b1;
        foreach (dma_q[k][i]) if (dma_q[k][i].slot == slot) return 1'b1;
        if (vif.rd_req_valid[k] && int'(vif.rd_req[k].slot) == slot) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void frames_step();
      int f;
      int s;

      // allocation of the next frame's slot
      alloc_slot = -1;
      f          = next_alloc;
      if (f < frame_total && rng.chance(20)) begin
        bit older_done;
        older_done = 1'b1;
        for (int g = FIRST_FRAME; g <= f - 2; g++) if (!f_done[g]) older_done = 1'b0;
        s = f % NUM_SLOTS;
        if (older_done && !slot_busy(s)) begin
          alloc_slot      = s;
          f_alloc[f]      = 1'b1;
          s_gen[s]        = f;
          s_rows[s]       = 0;
          s_timer[s]      = f_row_period[f];
          s_failed[s]     = 1'b0;
          s_fail_late[s]  = 1'b0;
          s_noise[s]      = rng.range(0, rows_of(f));
          if (f_fail_row[f] >= 0 && !f_fail_late[f]) begin
            s_failed[s]     = 1'b1;
            s_fail_row[s]   = f_fail_row[f];
            s_fail_cycle[s] = cycle;
          end
          for (int k = 0; k < NUM_REFS; k++) s_max_row[k][s] = -1;
          ctx_table[f%NUM_CTX] = ctx_of(f);
          next_alloc++;
          n_allocs++;
          last_progress = cycle;
        end
      end

      // start of posting, overlapping the previous frame's later posts
      for (f = FIRST_FRAME; f < frame_total; f++) begin
        if (!f_started[f] && f_alloc[f]) begin
          bit prev_half;
          prev_half = 1'b1;
          if (f > FIRST_FRAME)
            for (int k = 0; k < NUM_REFS; k++)
              if (f_posts_left[(f-1)*NUM_REFS+k] > 2 * f_posted[(f-1)*NUM_REFS+k]) prev_half = 1'b0;
          if (prev_half && rng.chance(2)) f_started[f] = 1'b1;
        end
      end

      // commit counters of the frames being written
      for (s = 0; s < NUM_SLOTS; s++) begin
        if (s_gen[s] >= FIRST_FRAME && s_rows[s] < rows_of(s_gen[s])) begin
          if (s_timer[s] > 0) s_timer[s]--;
          else begin
            s_rows[s]++;
            s_timer[s]    = f_row_period[s_gen[s]];
            last_progress = cycle;
            if (f_fail_late[s_gen[s]] && !s_failed[s] && s_rows[s] == f_fail_row[s_gen[s]]) begin
              s_failed[s]     = 1'b1;
              s_fail_late[s]  = 1'b1;
              s_fail_row[s]   = f_fail_row[s_gen[s]];
              s_fail_cycle[s] = cycle;
            end
          end
        end
      end

      // frames done once every window is posted and released
      for (f = FIRST_FRAME; f < frame_total; f++) begin
        if (f_started[f] && !f_done[f] && f_live[f] == 0) begin
          bit all;
          all = 1'b1;
          for (int k = 0; k < NUM_REFS; k++) if (f_posts_left[f*NUM_REFS+k] > 0) all = 1'b0;
          if (all) f_done[f] = 1'b1;
        end
      end
    endfunction

    // =========================================================================
    // Posters
    // =========================================================================

    function Window make_window(int k, int f);
      Window win;
      int    b;
      int    bx;
      int    by;
      win        = new();
      win.cache  = k;
      win.frame  = f;
      win.ctx    = f % NUM_CTX;
      win.gen    = f - 1 - k;
      win.slot   = win.gen % NUM_SLOTS;
      win.fine   = (k == 0);
      win.width  = win.fine ? block + 6 : block + rng.range(1, 2);
      win.height = win.fine ? block + 6 : block + rng.range(1, 2);

      // blocks in raster order with local motion, and some anywhere
      use_setup(setup_of(f));
      b = f_block_next[f*NUM_REFS+k];
      f_block_next[f*NUM_REFS+k] = (b + 1) % (blocks_x * blocks_y);
      bx = b % blocks_x;
      by = b / blocks_x;
      if (off_border_only) begin
        case (rng.range(0, 3))
          0: begin
            win.x0 = rng.range(-win.width - 6, 2 - win.width + win.width / 2);
            win.y0 = rng.range(-win.height - 6, height + 6);
          end
          1: begin
            win.x0 = rng.range(width - win.width / 2, width + 6);
            win.y0 = rng.range(-win.height - 6, height + 6);
          end
          2: begin
            win.x0 = rng.range(-win.width - 6, width + 6);
            win.y0 = rng.range(-win.height - 6, 2 - win.height + win.height / 2);
          end
          default: begin
            win.x0 = rng.range(-win.width - 6, width + 6);
            win.y0 = rng.range(height - win.height / 2, height + 6);
          end
        endcase
      end else if (!random_positions && rng.chance(75)) begin
        win.x0 = bx * block - 3 + rng.range(-12, 12);
        win.y0 = by * block - 3 + rng.range(-12, 12);
      end else begin
        win.x0 = rng.range(-win.width - 6, width + 6);
        win.y0 = rng.range(-win.height - 6, height + 6);
      end

      win.border = (win.x0 < 0) ? 1 : (win.x0 + win.width > width) ? 2 : (win.y0 < 0) ? 3 :
          (win.y0 + win.height > height) ? 4 : 0;
      win.strip0      = clamp(win.x0, 0, width - 1) / STRIP_PIXELS;
      win.strip1      = clamp(win.x0 + win.width - 1, 0, width - 1) / STRIP_PIXELS;
      win.trow0       = clamp(win.y0, 0, height - 1) / TILE_LINES;
      win.trow1       = clamp(win.y0 + win.height - 1, 0, height - 1) / TILE_LINES;
      win.reads_total = 0;
      win.reads_done  = 0;
      return win;
    endfunction

    function void add_read(Window win, int x, int y);
      ReadOp op;
      op        = new();
      op.win    = win;
      op.port   = rng.chance(50) ? WARP : EST;
      op.x      = x;
      op.y      = y;
      pending[op.port][win.cache].push_back(op);
      win.reads_total++;
    endfunction

    // Every tile of a window is read at least once, as the estimators do, so
    // no tile is still pending when the window is released, which slot
    // allocation relies on. Random lines are read on top.
    function void make_reads(Window win);
      int lines[$];
      int cols[$];
      use_setup(setup_of(win.gen));
      for (int t = win.trow0; t <= win.trow1; t++) begin
        int covered;
        int y;
        lines.delete();
        for (int l = win.y0; l < win.y0 + win.height; l++)
          if (clamp(l, 0, height - 1) / TILE_LINES == t) lines.push_back(l);
        covered = win.strip0 - 1;
        while (covered < win.strip1) begin
          int x;
          cols.delete();
          for (int c = win.x0; c < win.x0 + win.width; c++)
            if (clamp(c, 0, width - 1) / STRIP_PIXELS == covered + 1) cols.push_back(c);
          x = cols[rng.range(0, cols.size() - 1)];
          y = lines[rng.range(0, lines.size() - 1)];
          add_read(win, x, y);
          covered = clamp(x + SEG_PIXELS - 1, 0, width - 1) / STRIP_PIXELS;
          if (covered > win.strip1) covered = win.strip1;
        end
      end
      for (int r = rng.range(reads_min, reads_max) - 1; r > 0; r--)
        add_read(win, rng.range(win.x0, win.x0 + win.width - 1),
                 rng.range(win.y0, win.y0 + win.height - 1));
    endfunction

    function void posters_drive();
      for (int k = 0; k < NUM_REFS; k++) begin
        if (post_cur[k] == null && rng.chance(post_pct)) begin
          int choices[$];
          for (int f = FIRST_FRAME; f < frame_total; f++)
            if (f_started[f] && f_posts_left[f*NUM_REFS+k] > 0) choices.push_back(f);
          if (choices.size() > 0) begin
            int f;
            f                 = choices[rng.range(0, choices.size() - 1)];
            post_cur[k]       = make_window(k, f);
            post_wait_start[k] = cycle;
            post_saw_full[k]   = 1'b0;
            post_saw_exhaust[k] = 1'b0;
            f_posts_left[f*NUM_REFS+k]--;
            f_live[f]++;
          end
        end
        vif.post_valid[k] = (post_cur[k] != null);
        vif.post[k]       = '0;
        if (post_cur[k] != null) begin
          vif.post[k].ctx    = CTX_W'(post_cur[k].ctx);
          vif.post[k].x0     = (DIM_W + 2)'(post_cur[k].x0);
          vif.post[k].y0     = (DIM_W + 2)'(post_cur[k].y0);
          vif.post[k].width  = 6'(post_cur[k].width);
          vif.post[k].height = 6'(post_cur[k].height);
        end
      end
    endfunction

    // distinct tiles per bank of the live windows, those released lately and one more
    function bit tiles_fit(int k, Window extra, output int used0, output int used1);
      bit seen[longint];
      Window all[$];
      used0 = 0;
      used1 = 0;
      foreach (gone[k][i]) all.push_back(gone[k][i]);
      foreach (live[k][i]) all.push_back(live[k][i]);
      if (extra != null) all.push_back(extra);
      foreach (all[i]) begin
        for (int s = all[i].strip0; s <= all[i].strip1; s++)
          for (int t = all[i].trow0; t <= all[i].trow1; t++) begin
            longint key;
            key = tile_key(0, all[i].gen, s, t);
            if (!seen.exists(key)) begin
              seen[key] = 1'b1;
              if (s % 2 == 0) used0++;
              else used1++;
            end
          end
      end
      return used0 <= BANK_SLOTS && used1 <= BANK_SLOTS;
    endfunction

    // A window is safe to read when the walker can finish it without a release,
    // so a stalled read port never holds the release of an older window.
    function void update_safe(int k);
      bit seen[longint];
      int used0;
      int used1;
      bit ok;
      used0 = 0;
      used1 = 0;
      ok    = 1'b1;
      foreach (live[k][i]) begin
        for (int s = live[k][i].strip0; s <= live[k][i].strip1; s++)
          for (int t = live[k][i].trow0; t <= live[k][i].trow1; t++) begin
            longint key;
            key = tile_key(0, live[k][i].gen, s, t);
            if (!seen.exists(key)) begin
              seen[key] = 1'b1;
              if (s % 2 == 0) used0++;
              else used1++;
            end
          end
        if (used0 > BANK_SLOTS || used1 > BANK_SLOTS) ok = 1'b0;
        live[k][i].safe = ok;
      end
    endfunction

    function void posters_sample();
      for (int k = 0; k < NUM_REFS; k++) begin
        Window win;
        win = post_cur[k];
        if (win == null) continue;
        if (vif.post_ready[k]) begin
          if (int'(vif.post_handle[k]) != next_handle[k])
            fail($sformatf("cache %0d post %0d: handle %0d, expected %0d in ring order", k, n_posts,
                           vif.post_handle[k], next_handle[k]));
          if (live[k].size() >= NUM_HANDLES)
            fail($sformatf("cache %0d took a post with %0d handles live", k, live[k].size()));
          win.handle     = next_handle[k];
          win.posted     = cycle;
          next_handle[k] = (next_handle[k] + 1) % NUM_HANDLES;
          live[k].push_back(win);
          f_posted[win.frame*NUM_REFS+k]++;
          for (int s = win.strip0; s <= win.strip1; s++)
            for (int t = win.trow0; t <= win.trow1; t++) begin
              tile_posted[tile_key(k, win.gen, s, t)] = 1'b1;
              if (tile_block_row(win.gen, t) > s_max_row[k][win.slot]) s_max_row[k][win.slot] = tile_block_row(win.gen, t);
              if (tile_block_row(win.gen, t) >= s_rows[win.slot]) begin
                tile_early[tile_key(k, win.gen, s, t)] = 1'b1;
                n_commit_wait++;
              end
            end
          make_reads(win);
          update_safe(k);
          cov.post_event = post_saw_full[k] ? 1 : post_saw_exhaust[k] ? 2 :
              (cycle > post_wait_start[k]) ? 3 : 0;
          cov.fine   = win.fine;
          cov.border = win.border;
          cov.cg_post.sample();
          n_posts++;
          post_cur[k]         = null;
          post_unexplained[k] = 0;
          last_progress       = cycle;
        end else begin
          int used0;
          int used1;
          bit fit;
          bit quiet;
          fit = tiles_fit(k, win, used0, used1);
          if (live[k].size() >= NUM_HANDLES) begin
            if (!post_saw_full[k]) n_table_full++;
            post_saw_full[k] = 1'b1;
          end else if (!fit) begin
            if (!post_saw_exhaust[k]) n_exhausted++;
            post_saw_exhaust[k] = 1'b1;
          end

          // A post may wait only for a handle, a slot or the refill queue. A
          // design may keep room for a whole window of refills, so the queue
          // counts as free only with that much room.
          quiet = !vif.rd_req_valid[k] &&
              dma_q[k].size() + WIN_STRIPS * WIN_ROWS <= REFILL_DEPTH;
          for (int s = 0; s < NUM_SLOTS; s++) if (s_max_row[k][s] >= s_rows[s]) quiet = 1'b0;
          if (live[k].size() + gone[k].size() < NUM_HANDLES && fit && quiet) post_unexplained[k]++;
          else post_unexplained[k] = 0;
          if (post_stall_check && post_unexplained[k] == POST_STALL_LIMIT)
            fail($sformatf({"cache %0d post (frame %0d at %0d,%0d %0dx%0d) held %0d cycles with ",
                            "%0d handles live, %0d and %0d tiles per bank and at most 4 refills in flight"},
                           k, win.frame, win.x0, win.y0, win.width, win.height, POST_STALL_LIMIT,
                           live[k].size(), used0, used1));
        end
      end
    endfunction

    // =========================================================================
    // Readers
    // =========================================================================

    function void readers_drive();
      for (int p = 0; p < PORTS; p++)
        for (int k = 0; k < NUM_REFS; k++) begin
          if (req_cur[p][k] == null && pending[p][k].size() > 0 && rng.chance(req_pct)) begin
            int choices[$];
            foreach (pending[p][k][i]) if (pending[p][k][i].win.safe) choices.push_back(i);
            if (choices.size() > 0) begin
              int i;
              i                   = choices[rng.range(0, choices.size() - 1)];
              req_cur[p][k]       = pending[p][k][i];
              req_cur[p][k].offered = cycle;
              pending[p][k].delete(i);
            end
          end
          vif.req_valid[p][k] = (req_cur[p][k] != null);
          vif.req[p][k]       = '0;
          if (req_cur[p][k] != null) begin
            vif.req[p][k].handle = handle_t'(req_cur[p][k].win.handle);
            vif.req[p][k].ctx    = CTX_W'(req_cur[p][k].win.ctx);
            vif.req[p][k].x      = (DIM_W + 2)'(req_cur[p][k].x);
            vif.req[p][k].y      = (DIM_W + 2)'(req_cur[p][k].y);
          end
        end
    endfunction

    // the slot-row state a read of this tile must see
    function void slot_poison(ReadOp op, int trow, output bit must, output bit either);
      int s;
      s      = op.win.slot;
      must   = 1'b0;
      either = 1'b0;
      if (s_failed[s] && tile_block_row(op.win.gen, trow) >= s_fail_row[s]) begin
        if (s_fail_late[s] && op.accepted <= s_fail_cycle[s] + 2) either = 1'b1;
        else must = 1'b1;
      end
    endfunction

    function void check_rsp(ReadOp op, cache_rsp_t rsp);
      Window win;
      int    cy;
      int    trow;
      int    kind;
      int    poison_kind;
      bit    stall;
      bit    bad;
      string what;
      win         = op.win;
      use_setup(setup_of(win.gen));
      cy          = clamp(op.y, 0, height - 1);
      trow        = cy / TILE_LINES;
      kind        = 0;
      poison_kind = 0;
      stall       = 1'b0;
      bad         = 1'b0;
      what        = "";

      if (rsp.line_outside != (op.y < 0 || op.y >= height)) begin
        bad  = 1'b1;
        what = {what, $sformatf(" line_outside %0d", rsp.line_outside)};
      end
      for (int i = 0; i < SEG_PIXELS; i++) begin
        int cx;
        int strip;
        bit out;
        cx    = clamp(op.x + i, 0, width - 1);
        strip = cx / STRIP_PIXELS;
        out   = (op.x + i < 0) || (op.x + i >= width);
        if (rsp.outside[i] != out) begin
          bad  = 1'b1;
          what = {what, $sformatf(" outside[%0d] %0d", i, rsp.outside[i])};
        end
        if (strip > win.strip1) begin
          if (rsp.poison[i]) begin
            bad  = 1'b1;
            what = {what, $sformatf(" poison[%0d] set past the last strip", i)};
          end
        end else begin
          bit     by_burst;
          bit     by_slot;
          bit     either;
          bit     expect_poison;
          longint key;
          by_burst = burst_error(win.gen, strip, trow);
          slot_poison(op, trow, by_slot, either);
          expect_poison = by_burst || by_slot;
          if (either && !by_burst) n_either++;
          else if (rsp.poison[i] != expect_poison) begin
            bad  = 1'b1;
            what = {what, $sformatf(" poison[%0d] %0d expected %0d", i, rsp.poison[i], expect_poison)};
          end
          if (by_burst) poison_kind |= 1;
          if (by_slot) poison_kind |= 2;
          if (!expect_poison && !either) begin
            logic [PIXEL_W-1:0] want;
            want = pixel(win.gen, cx, cy);
            n_checked_pixels++;
            if (rsp.pixels[i] != want) begin
              bad  = 1'b1;
              what = {what, $sformatf(" pixel[%0d] (%0d,%0d) %h expected %h", i, cx, cy,
                                      rsp.pixels[i], want)};
            end
          end

          // outcome of the tile for coverage
          key = tile_key(win.cache, win.gen, strip, trow);
          if (tile_issue.exists(key)) begin
            if (tile_issue[key] >= win.posted) kind = 2;
            else if ((!tile_done.exists(key) || tile_done[key] >= win.posted) && kind < 1) kind = 1;
            if (!tile_done.exists(key) || tile_done[key] >= op.accepted) stall = 1'b1;
          end else begin
            bad  = 1'b1;
            what = {what, $sformatf(" tile (%0d,%0d) never refilled", strip, trow)};
          end
        end
      end
      if (bad)
        fail($sformatf({"cache %0d %s read %0d: handle %0d frame %0d window %0d,%0d %0dx%0d ",
                        "strips %0d-%0d rows %0d-%0d, read (%0d,%0d) accepted at %0d:%s"},
                       win.cache, op.port == EST ? "est" : "warp", n_reads, win.handle,
                       win.frame, win.x0, win.y0, win.width, win.height, win.strip0,
                       win.strip1, win.trow0, win.trow1, op.x, op.y, op.accepted, what));

      case (kind)
        0: n_hit++;
        1: n_pending_hit++;
        default: n_miss++;
      endcase
      if (poison_kind & 1) n_poison_burst++;
      if (poison_kind & 2) n_poison_slot++;
      if (stall) n_stall_pending++;
      cov.kind          = kind;
      cov.port          = op.port;
      cov.poison        = poison_kind;
      cov.stall_pending = stall;
      cov.outside       = (op.y < 0 || op.y >= height) ? 2 :
          (op.x < 0 || op.x + SEG_PIXELS > width) ? 1 : 0;
      cov.cg_read.sample();
    endfunction

    // oldest unanswered read of a port and the state of its tiles
    function string port_head(int p, int k);
      ReadOp op;
      string text;
      int    cy;
      if (inflight[p][k].size() > 0) op = inflight[p][k][0];
      else if (req_cur[p][k] != null) op = req_cur[p][k];
      else return "idle";
      use_setup(setup_of(op.win.gen));
      cy   = clamp(op.y, 0, height - 1);
      text = $sformatf("%s read (%0d,%0d) of handle %0d posted at %0d, %s at %0d, tiles",
                       p == EST ? "est" : "warp", op.x, op.y, op.win.handle, op.win.posted,
                       inflight[p][k].size() > 0 ? "accepted" : "offered",
                       inflight[p][k].size() > 0 ? op.accepted : op.offered);
      for (int s = clamp(op.x, 0, width - 1) / STRIP_PIXELS;
           s <= clamp(op.x + SEG_PIXELS - 1, 0, width - 1) / STRIP_PIXELS && s <= op.win.strip1; s++) begin
        longint key;
        key  = tile_key(k, op.win.gen, s, cy / TILE_LINES);
        text = {text, $sformatf(" (%0d,%0d) refill issued %0d done %0d", s, cy / TILE_LINES,
                                tile_issue.exists(key) ? tile_issue[key] : -1,
                                tile_done.exists(key) ? tile_done[key] : -1)};
      end
      return text;
    endfunction

    // Latest end of a window's walk. The walk starts after the post is split
    // and the previous walk has ended, and it can wait for a slot or queue
    // room only until its own last refill is queued, which is no later than
    // that refill's issue. Set at the release, when every refill is known.
    function void walk_bound(Window win);
      longint begin_cycle;
      int     tiles;
      int     k;
      k           = win.cache;
      tiles       = (win.strip1 - win.strip0 + 1) * (win.trow1 - win.trow0 + 1);
      begin_cycle = win.posted + 3;
      if (walk_end[k] + 1 > begin_cycle) begin_cycle = walk_end[k] + 1;
      for (int s = win.strip0; s <= win.strip1; s++)
        for (int t = win.trow0; t <= win.trow1; t++) begin
          longint key;
          key = tile_key(k, win.gen, s, t);
          if (tile_issue.exists(key) && tile_issue[key] >= win.posted && tile_issue[key] + 1 > begin_cycle)
            begin_cycle = tile_issue[key] + 1;
        end
      win.walked  = begin_cycle + tiles + WALK_SLACK;
      walk_end[k] = win.walked;
    endfunction

    // Earliest cycle a read can be answered: its window walked and the tiles
    // it touches refilled. -1 when such a tile has no finished refill.
    function longint ready_cycle(ReadOp op);
      Window  win;
      longint ready;
      int     k;
      int     cy;
      win   = op.win;
      k     = win.cache;
      ready = op.accepted;
      if (win.walked > ready) ready = win.walked;
      use_setup(setup_of(win.gen));
      cy = clamp(op.y, 0, height - 1);
      for (int s = clamp(op.x, 0, width - 1) / STRIP_PIXELS;
           s <= clamp(op.x + SEG_PIXELS - 1, 0, width - 1) / STRIP_PIXELS && s <= win.strip1; s++) begin
        longint key;
        key = tile_key(k, win.gen, s, cy / TILE_LINES);
        if (!tile_done.exists(key)) return -1;
        if (tile_done[key] + 1 > ready) ready = tile_done[key] + 1;
      end
      return ready;
    endfunction

    // A read is answered promptly once it is ready and heads its port,
    // whatever the other port is waiting for. Refill beats into the cache
    // take the banks first and are not counted. Judged at the release of the
    // window, when every refill of its walk has been issued.
    function void check_prompt(ReadOp op);
      longint ready;
      longint start;
      longint beats;
      longint wait_cycles;
      int     k;
      k     = op.win.cache;
      ready = ready_cycle(op);
      start = (ready > op.port_free) ? ready : op.port_free;
      if (ready < 0 || cycle - start >= BEAT_HISTORY) return;
      beats       = op.beats_end - beat_history[k][start%BEAT_HISTORY];
      wait_cycles = op.responded - start - beats;
      if (wait_cycles < 0) wait_cycles = 0;
      n_timed++;
      if (wait_cycles > max_ready_wait) max_ready_wait = int'(wait_cycles);
      if (wait_cycles > READY_LIMIT) begin
        longint last_miss;
        longint ev[5];
        last_miss = -1;
        for (int s = op.win.strip0; s <= op.win.strip1; s++)
          for (int t = op.win.trow0; t <= op.win.trow1; t++) begin
            longint key;
            key = tile_key(k, op.win.gen, s, t);
            if (tile_issue.exists(key) && tile_issue[key] >= op.win.posted && tile_issue[key] > last_miss)
              last_miss = tile_issue[key];
          end
        for (int e = 0; e < 5; e++)
          ev[e] = event_history[k][op.responded%BEAT_HISTORY][e] - event_history[k][start%BEAT_HISTORY][e];
        fail($sformatf({"cache %0d %s read (%0d,%0d) of handle %0d answered at %0d, %0d cycles after ",
                        "it was ready at the head of its port at %0d (%0d refill beats not counted). ",
                        "Window posted %0d, walk bound %0d, read taken %0d, port free %0d, last refill of the ",
                        "window's walk issued %0d. During the wait: post held %0d cycles, %0d releases, %0d ",
                        "refill requests, %0d est and %0d warp responses. Other port at the answer: %s"},
                       k, op.port == EST ? "est" : "warp", op.x, op.y, op.win.handle, op.responded,
                       wait_cycles, start, beats, op.win.posted, op.win.walked, op.accepted, op.port_free, last_miss,
                       ev[0], ev[1], ev[2], ev[3], ev[4], op.note));
      end
    endfunction

    function void readers_sample();
      for (int p = 0; p < PORTS; p++)
        for (int k = 0; k < NUM_REFS; k++) begin
          // responses of the requests taken before this cycle
          if (vif.rsp_valid[p][k]) begin
            if (inflight[p][k].size() == 0)
              fail($sformatf("cache %0d %s port: response with no request", k, p == EST ? "est" : "warp"));
            else begin
              ReadOp op;
              op = inflight[p][k].pop_front();
              check_rsp(op, vif.rsp[p][k]);
              op.responded = cycle;
              op.port_free = last_rsp[p][k];
              op.beats_end = beats_total[k];
              last_rsp[p][k] = cycle;
              op.win.answered.push_back(op);
              if (cycle - op.accepted > READY_LIMIT) op.note = port_head(1 - p, k);
              op.win.reads_done++;
              n_reads++;
              last_progress = cycle;
            end
          end
          if (req_cur[p][k] != null) begin
            if (vif.req_ready[p][k]) begin
              req_cur[p][k].accepted = cycle;
              inflight[p][k].push_back(req_cur[p][k]);
              req_cur[p][k] = null;
              last_progress = cycle;
            end
          end
        end

      // one port answering while the other waits on a refill
      for (int k = 0; k < NUM_REFS; k++)
        for (int p = 0; p < PORTS; p++)
          if (vif.rsp_valid[p][k] && req_cur[1-p][k] != null && cycle - req_cur[1-p][k].offered > 20)
            n_port_alone++;
    endfunction

    // =========================================================================
    // Releaser
    // =========================================================================

    function void releaser_drive();
      for (int k = 0; k < NUM_REFS; k++) begin
        while (gone[k].size() > 0 && cycle - gone[k][0].released > 40) void'(gone[k].pop_front());
        if (rel_cur[k] == null && live[k].size() > 0 &&
            live[k][0].reads_done == live[k][0].reads_total) begin
          bit go;
          bit nothing_to_post;
          nothing_to_post = 1'b1;
          for (int f = FIRST_FRAME; f < frame_total; f++)
            if (f_started[f] && f_posts_left[f*NUM_REFS+k] > 0) nothing_to_post = 1'b0;
          if (post_cur[k] != null) nothing_to_post = 1'b0;
          if (!nothing_to_post) idle_since[k] = cycle;
          if (release_late)
            go = live[k].size() >= NUM_HANDLES - rng.range(0, 3) ||
                (post_cur[k] != null && cycle - post_wait_start[k] > 150) ||
                (nothing_to_post && cycle - idle_since[k] > 50) || rng.chance(1);
          else go = rng.chance(release_pct);
          if (go) rel_cur[k] = live[k][0];
        end
        vif.release_valid[k]  = (rel_cur[k] != null);
        vif.release_handle[k] = (rel_cur[k] != null) ? handle_t'(rel_cur[k].handle) : '0;
      end
    endfunction

    function void releaser_sample();
      for (int k = 0; k < NUM_REFS; k++) begin
        if (rel_cur[k] != null && vif.release_ready[k]) begin
          Window win;
          win = live[k].pop_front();
          if (win != rel_cur[k]) fail($sformatf("cache %0d release out of order", k));
          walk_bound(win);
          foreach (win.answered[i]) check_prompt(win.answered[i]);
          win.answered.delete();
          win.released = cycle;
          gone[k].push_back(win);
          f_live[win.frame]--;
          rel_cur[k] = null;
          n_releases++;
          update_safe(k);
          last_progress = cycle;
        end
      end
    endfunction

    // =========================================================================
    // DMA stand-in
    // =========================================================================

    function void dma_drive();
      int choices[$];

      for (int k = 0; k < NUM_REFS; k++)
        vif.rd_req_ready[k] = dma_outstanding < MAX_RD_OUTSTANDING && rng.chance(rd_ready_pct);

      // one beat of one requester a cycle, bursts in order per requester
      beat_cache = -1;
      for (int k = 0; k < NUM_REFS; k++)
        if (dma_q[k].size() > 0 && dma_q[k][0].due <= cycle) choices.push_back(k);
      if (choices.size() > 0 && rng.chance(beat_pct)) beat_cache = choices[rng.range(0, choices.size() - 1)];

      vif.rd_valid = '0;
      vif.rd_data  = '0;
      vif.rd_last  = 1'b0;
      vif.rd_err   = 1'b0;
      if (beat_cache >= 0) begin
        Burst b;
        int   line;
        b                        = dma_q[beat_cache][0];
        line                     = b.trow * TILE_LINES + b.beat;
        vif.rd_valid[beat_cache] = 1'b1;
        for (int i = 0; i < STRIP_PIXELS; i++)
          vif.rd_data[i*PIXEL_W+:PIXEL_W] = stored(b.gen, b.strip * STRIP_PIXELS + i, line);
        vif.rd_last = (b.beat == TILE_LINES - 1);
        vif.rd_err  = b.err && b.err_beats[b.beat];
      end
    endfunction

    function void dma_sample();
      // beat driven this cycle
      if (beat_cache >= 0) begin
        Burst b;
        b = dma_q[beat_cache][0];
        b.beat++;
        beats_total[beat_cache]++;
        last_progress = cycle;
        if (b.beat == TILE_LINES) begin
          void'(dma_q[beat_cache].pop_front());
          dma_outstanding--;
          tile_done[tile_key(b.cache, b.gen, b.strip, b.trow)] = cycle;
        end
      end

      for (int k = 0; k < NUM_REFS; k++) begin
        dma_rd_req_t req;
        req = vif.rd_req[k];
        if (rd_req_wait[k] && (!vif.rd_req_valid[k] || req != rd_req_last[k]))
          fail($sformatf("cache %0d refill request changed or dropped before it was taken", k));
        rd_req_wait[k] = vif.rd_req_valid[k] && !vif.rd_req_ready[k];
        rd_req_last[k] = req;
        if (vif.rd_req_valid[k] && vif.rd_req_ready[k]) refill_taken(k, req);
      end
    endfunction

    function void refill_taken(int k, dma_rd_req_t req);
      Burst   b;
      int     s;
      longint offset;
      longint index;
      int     line;
      longint key;
      int     want_frame;
      logic [63:0] mask;

      s = int'(req.slot);
      b = new();
      b.cache = k;
      b.addr  = longint'(req.addr);
      b.slot  = s;
      if (s >= NUM_SLOTS || s_gen[s] < 0) begin
        fail($sformatf("cache %0d refill names slot %0d, which holds no frame", k, s));
        return;
      end
      b.gen  = s_gen[s];
      use_setup(setup_of(b.gen));
      offset = b.addr - slot_base[s];
      index  = offset / BEAT_BYTES;
      line   = int'(index % height_pad);
      b.strip = int'(index / height_pad);
      b.trow  = line / TILE_LINES;
      if (offset < 0 || offset % BEAT_BYTES != 0 || b.strip >= strips || line % TILE_LINES != 0)
        fail($sformatf("cache %0d refill address %h is not a tile of slot %0d (base %h)", k,
                       req.addr, s, slot_base[s]));
      if (int'(req.beats) != TILE_LINES)
        fail($sformatf("cache %0d refill of %0d beats", k, req.beats));
      if (tile_block_row(b.gen, b.trow) >= s_rows[s])
        fail($sformatf("cache %0d refill of slot %0d strip %0d tile row %0d (block row %0d) issued with %0d rows committed",
                       k, s, b.strip, b.trow, tile_block_row(b.gen, b.trow), s_rows[s]));
      key = tile_key(k, b.gen, b.strip, b.trow);
      if (!tile_posted.exists(key))
        fail($sformatf("cache %0d refill of slot %0d strip %0d tile row %0d, which no window of frame %0d named",
                       k, s, b.strip, b.trow, b.gen));
      want_frame = b.gen + 1 + k;
      if (int'(req.frame) != want_frame % (1 << FRAME_W) || int'(req.ctx) != want_frame % NUM_CTX)
        fail($sformatf("cache %0d refill of slot %0d carries frame %0d ctx %0d, expected frame %0d ctx %0d",
                       k, s, req.frame, req.ctx, want_frame, want_frame % NUM_CTX));

      b.err       = burst_error(b.gen, b.strip, b.trow);
      mask        = rng.next();
      b.err_beats = mask[7:0];
      if (b.err_beats == 0) b.err_beats = 8'h80;
      b.beat = 0;
      b.due  = cycle + latency + rng.range(0, jitter);
      if (dma_q[k].size() > 0 && dma_q[k][$].due > b.due) b.due = dma_q[k][$].due;
      dma_q[k].push_back(b);
      dma_outstanding++;
      n_refills++;
      last_progress = cycle;

      cov.refetch     = tile_refills.exists(key);
      cov.refill_err  = b.err;
      cov.commit_wait = tile_early.exists(key);
      cov.cg_refill.sample();
      tile_issue[key]   = cycle;
      tile_refills[key] = tile_refills.exists(key) ? tile_refills[key] + 1 : 1;
      if (tile_done.exists(key)) tile_done.delete(key);
    endfunction

    // =========================================================================
    // Cycle
    // =========================================================================

    function void drive();
      frames_step();
      vif.rst_n            = 1'b1;
      vif.slot_alloc_valid = (alloc_slot >= 0);
      vif.slot_alloc       = SLOT_W'((alloc_slot >= 0) ? alloc_slot : 0);
      for (int c = 0; c < NUM_CTX; c++) vif.ctx_table[c] = ctx_table[c];
      for (int s = 0; s < NUM_SLOTS; s++) begin
        vif.slot_commit[s].pix_rows   = BY_W'(s_rows[s]);
        vif.slot_commit[s].dec_rows   = BY_W'(s_rows[s]);
        vif.slot_commit[s].field_rows = BY_W'(s_rows[s]);
        vif.slot_commit[s].failed     = s_failed[s];
        vif.slot_commit[s].fail_row   = BY_W'(s_failed[s] ? s_fail_row[s] : s_noise[s]);
      end
      posters_drive();
      readers_drive();
      releaser_drive();
      dma_drive();
    endfunction

    function void drive_reset();
      vif.rst_n            = 1'b0;
      vif.slot_alloc_valid = 1'b0;
      vif.slot_alloc       = '0;
      for (int c = 0; c < NUM_CTX; c++) vif.ctx_table[c] = ctx_table[c];
      for (int s = 0; s < NUM_SLOTS; s++) begin
        vif.slot_commit[s]          = '0;
        vif.slot_commit[s].pix_rows = BY_W'(s_rows[s]);
      end
      vif.post_valid     = '0;
      vif.post           = '0;
      vif.req_valid      = '0;
      vif.req            = '0;
      vif.release_valid  = '0;
      vif.release_handle = '0;
      vif.rd_req_ready   = '0;
      vif.rd_valid       = '0;
      vif.rd_data        = '0;
      vif.rd_last        = 1'b0;
      vif.rd_err         = 1'b0;
    endfunction

    function bit all_done();
      for (int f = FIRST_FRAME; f < frame_total; f++) if (!f_done[f]) return 1'b0;
      for (int k = 0; k < NUM_REFS; k++) begin
        if (live[k].size() > 0 || post_cur[k] != null || dma_q[k].size() > 0) return 1'b0;
        for (int p = 0; p < PORTS; p++)
          if (pending[p][k].size() > 0 || inflight[p][k].size() > 0 || req_cur[p][k] != null) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void dump_state();
      for (int k = 0; k < NUM_REFS; k++) begin
        $display("  cache %0d: %0d live (oldest handle %0d, %0d/%0d reads), post %s, ready %0b, %0d refills queued",
                 k, live[k].size(), live[k].size() > 0 ? live[k][0].handle : -1,
                 live[k].size() > 0 ? live[k][0].reads_done : 0,
                 live[k].size() > 0 ? live[k][0].reads_total : 0,
                 post_cur[k] != null ? "waiting" : "none", vif.post_ready[k], dma_q[k].size());
        for (int p = 0; p < PORTS; p++)
          $display("    %s port: %0d pending, %0d in flight, request %s (ready %0b)",
                   p == EST ? "est" : "warp", pending[p][k].size(), inflight[p][k].size(),
                   req_cur[p][k] != null ? $sformatf("handle %0d (%0d,%0d)", req_cur[p][k].win.handle,
                                                     req_cur[p][k].x, req_cur[p][k].y) : "none",
                   vif.req_ready[p][k]);
      end
      for (int s = 0; s < NUM_SLOTS; s++)
        $display("  slot %0d: frame %0d, %0d of %0d rows committed, failed %0b row %0d", s, s_gen[s],
                 s_rows[s], rows_of(s_gen[s] < 0 ? 0 : s_gen[s]), s_failed[s], s_fail_row[s]);
    endfunction

    function void debug_tiles();
      int used0;
      int used1;
      int live0;
      int live1;
      int unpinned;
      for (int k = 0; k < NUM_REFS; k++) begin
        void'(tiles_fit(k, post_cur[k], used0, used1));
        void'(tiles_fit(k, null, live0, live1));
        unpinned = 0;
        foreach (dma_q[k][i]) begin
          bit pinned;
          pinned = 1'b0;
          foreach (live[k][j])
            if (live[k][j].gen == dma_q[k][i].gen && dma_q[k][i].strip >= live[k][j].strip0 &&
                dma_q[k][i].strip <= live[k][j].strip1 && dma_q[k][i].trow >= live[k][j].trow0 &&
                dma_q[k][i].trow <= live[k][j].trow1)
              pinned = 1'b1;
          if (!pinned) unpinned++;
        end
        $display("DEBUG cycle %0d cache %0d: %0d live (oldest handle %0d, youngest %0d), %0d released lately, post %s, tiles per bank %0d and %0d, with the post %0d and %0d, %0d refills at the DMA (%0d of tiles no live window names), request %0b",
                 cycle, k, live[k].size(), live[k].size() > 0 ? live[k][0].handle : -1,
                 live[k].size() > 0 ? live[k][$].handle : -1, gone[k].size(),
                 post_cur[k] != null ? "waiting" : "none", live0, live1, used0, used1,
                 dma_q[k].size(), unpinned, vif.rd_req_valid[k]);
      end
    endfunction

    function void sample();
      for (int k = 0; k < NUM_REFS; k++) begin
        beat_history[k][cycle%BEAT_HISTORY]     = beats_total[k];
        event_history[k][cycle%BEAT_HISTORY][0] = n_post_held[k];
        event_history[k][cycle%BEAT_HISTORY][1] = n_release_taken[k];
        event_history[k][cycle%BEAT_HISTORY][2] = n_refill_taken[k];
        event_history[k][cycle%BEAT_HISTORY][3] = n_answers[EST][k];
        event_history[k][cycle%BEAT_HISTORY][4] = n_answers[WARP][k];
        if (post_cur[k] != null && !vif.post_ready[k]) n_post_held[k]++;
        if (vif.release_valid[k] && vif.release_ready[k]) n_release_taken[k]++;
        if (vif.rd_req_valid[k] && vif.rd_req_ready[k]) n_refill_taken[k]++;
        for (int p = 0; p < PORTS; p++) if (vif.rsp_valid[p][k]) n_answers[p][k]++;
      end
      if (debug_from >= 0 && cycle >= debug_from && cycle <= debug_to && cycle % 20 == 0) debug_tiles();
      releaser_sample();
      posters_sample();
      readers_sample();
      dma_sample();

      if (cycle - last_progress > WATCHDOG) begin
        fail($sformatf("hang: nothing progressed for %0d cycles", WATCHDOG));
        dump_state();
        finished = 1'b1;
      end
      if (all_done()) begin
        drain++;
        if (drain > 300) begin
          for (int k = 0; k < NUM_REFS; k++)
            if (vif.rd_req_valid[k]) fail($sformatf("cache %0d requests a refill after the last window", k));
          finished = 1'b1;
        end
      end
      cycle++;
    endfunction

    function void report();
      $display("RESULT cache mode %s seed %0d B %0d %0dx%0d: %0d posts, %0d reads, %0d pixels checked, %0d releases, %0d refills, %0d allocations, %0d cycles",
               mode, seed, block, width, height, n_posts, n_reads, n_checked_pixels, n_releases,
               n_refills, n_allocs, cycle);
      $display("RESULT cache reads: %0d hit, %0d pending hit, %0d miss, %0d stalled on pending, %0d poisoned by burst, %0d by slot row, %0d either (late failure)",
               n_hit, n_pending_hit, n_miss, n_stall_pending, n_poison_burst, n_poison_slot, n_either);
      $display("RESULT cache posts: %0d waits on a full table, %0d on exhausted slots, %0d tiles posted before their row was committed, %0d responses while the other port waited",
               n_table_full, n_exhausted, n_commit_wait, n_port_alone);
      $display("RESULT cache reads timed from ready: %0d, longest wait at the port head %0d cycles",
               n_timed, max_ready_wait);
      $display("RESULT cache coverage: read %0.1f%%, post %0.1f%%, refill %0.1f%%",
               cov.cg_read.get_inst_coverage(), cov.cg_post.get_inst_coverage(),
               cov.cg_refill.get_inst_coverage());
      if (n_posts == 0 || n_reads == 0) fail("no window was read");
      if (errors == 0) $display("TEST PASSED");
      else $display("ERROR %0d errors, TEST FAILED", errors);
    endfunction
  endclass

  // ===========================================================================
  // Run
  // ===========================================================================

  Env env;

  initial begin
    env = new(bus);
    env.configure();
    env.drive_reset();
    repeat (10) @(posedge clk);
    #1;
    forever begin
      env.drive();
      #7;
      env.sample();
      if (env.finished) break;
      @(posedge clk);
      #1;
    end
    env.report();
    $finish;
  end

endmodule
