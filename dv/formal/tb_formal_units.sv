// =============================================================================
// tb_formal_units.sv : random drive of the datapath property wrappers
// =============================================================================

module tb_formal_units;
  import vtnr_pkg::*;
  import vtnr_fine_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned RUN_CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = RUN_CYCLES + 1000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned PHASE_CYCLES = 500;
  localparam int unsigned REFINED = NUM_REFS - 1;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR seed %0d: watchdog after %0d cycles", seed, cycle);
      $fatal(1, "TEST FAILED watchdog");
    end
  end

  // ===========================================================================
  // Property wrappers
  // ===========================================================================

  // median unit
  logic                             med_advance;
  logic                             med_valid;
  logic                             med_mean = 1'b0;
  logic [ PIXEL_W-1:0]              med_cur;
  logic [NUM_REFS-1:0][PIXEL_W-1:0] med_cand;
  logic [NUM_REFS-1:0]              med_cand_valid;

  vtnr_median_props u_median (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_advance   (med_advance),
      .i_valid     (med_valid),
      .i_mean      (med_mean),
      .i_cur       (med_cur),
      .i_cand      (med_cand),
      .i_cand_valid(med_cand_valid)
  );

  // fine search
  logic                     fine_start;
  search_cfg_t              fine_search;
  logic        [GRID_N-1:0] fine_first_mask;
  window_t                  fine_window;
  cur_block_t               fine_current;
  logic signed [LEVEL_W-1:0] fine_offset;

  vtnr_fine_search_props u_fine (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (fine_start),
      .i_search    (fine_search),
      .i_first_mask(fine_first_mask),
      .i_window    (fine_window),
      .i_current   (fine_current),
      .i_offset    (fine_offset)
  );

  // composer front
  ctx_t        [ NUM_CTX-1:0] front_ctx_table;
  logic                       front_desc_valid;
  desc_t                      front_desc;
  logic                       front_query_ready;
  logic                       front_query_failed;
  band_entry_t                front_entry;
  logic        [REFINED-1:0]  front_post_ready;
  handle_t     [REFINED-1:0]  front_post_handle;
  logic                       front_item_ready;

  vtnr_composer_front_props u_front (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ctx_table   (front_ctx_table),
      .i_desc_valid  (front_desc_valid),
      .i_desc        (front_desc),
      .i_query_ready (front_query_ready),
      .i_query_failed(front_query_failed),
      .i_entry       (front_entry),
      .i_post_ready  (front_post_ready),
      .i_post_handle (front_post_handle),
      .i_item_ready  (front_item_ready)
  );

  // composer refinement
  logic      [           1:0]                            refine_ready;
  desc_t                                                 refine_desc;
  logic                                                  refine_bypass;
  logic      [           2:0]                            refine_refs;
  vec_t      [   REFINED-1:0]                            refine_pred;
  vec_comp_t [   REFINED-1:0]                            refine_low_x;
  vec_comp_t [   REFINED-1:0]                            refine_low_y;
  logic                                                  refine_block16;
  logic      [   RANGE_W-1:0]                            refine_range;
  logic      [   REFINED-1:0][LEVEL_W-1:0]               refine_offset;
  logic                                                  refine_cur_wr;
  logic      [           3:0]                            refine_cur_line;
  logic      [STRIP_PIXELS-1:0][PIXEL_W-1:0]             refine_cur_data;
  logic      [   REFINED-1:0]                            refine_window_wr;
  logic      [   REFINED-1:0][           4:0]            refine_window_line;
  logic      [   REFINED-1:0][SEG_PIXELS-1:0][PIXEL_W-1:0] refine_window_data;
  logic                                                  refine_desc_ready;

  vtnr_composer_refine_props u_refine (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_slot_ready  (refine_ready),
      .i_slot_desc   (refine_desc),
      .i_slot_bypass (refine_bypass),
      .i_slot_refs   (refine_refs),
      .i_slot_pred   (refine_pred),
      .i_slot_poison ('0),
      .i_slot_low_x  (refine_low_x),
      .i_slot_low_y  (refine_low_y),
      .i_slot_block16(refine_block16),
      .i_slot_range  (refine_range),
      .i_slot_offset (refine_offset),
      .i_cur_wr      (refine_cur_wr),
      .i_cur_slot    (1'b0),
      .i_cur_line    (refine_cur_line),
      .i_cur_data    (refine_cur_data),
      .i_window_wr   (refine_window_wr),
      .i_window_slot (1'b0),
      .i_window_line (refine_window_line),
      .i_window_part ('0),
      .i_window_data (refine_window_data),
      .i_desc_ready  (refine_desc_ready)
  );

  // fine loader, whose line buffer and cache answer every request in order
  ctx_t       [NUM_CTX-1:0] load_ctx_table;
  logic                     load_desc_valid;
  desc_t                    load_desc;
  logic                     load_take;
  logic                     load_lb_ready;
  logic                     load_lb_rsp_valid;
  logic       [ WORD_W-1:0] load_lb_rsp_data;
  logic                     load_cache_ready;
  logic                     load_cache_rsp_valid;
  cache_rsp_t               load_cache_rsp;

  vtnr_fine_load_props u_load (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_ctx_table      (load_ctx_table),
      .i_desc_valid     (load_desc_valid),
      .i_desc           (load_desc),
      .i_take           (load_take),
      .i_lb_req_ready   (load_lb_ready),
      .i_lb_rsp_valid   (load_lb_rsp_valid),
      .i_lb_rsp_data    (load_lb_rsp_data),
      .i_cache_req_ready(load_cache_ready),
      .i_cache_rsp_valid(load_cache_rsp_valid),
      .i_cache_rsp      (load_cache_rsp)
  );

  // sequencer, with a small input stage, pipeline and DMA around it
  cfg_t                      seq_cfg;
  logic                      seq_commit_pending;
  logic                      seq_flush_pending;
  logic                      seq_sof_req;
  logic        [STEER_W-1:0] seq_sof_steer;
  logic        [STEER_W-1:0] seq_next_steer;
  logic                      seq_frame_end;
  logic        [CTX_W-1:0]   seq_frame_end_ctx;
  logic                      seq_frame_malformed;
  logic                      seq_extra_lines;
  logic                      seq_cut_valid;
  logic        [CTX_W-1:0]   seq_cut_ctx;
  logic                      seq_cut;
  logic                      seq_filtered;
  logic        [CTX_W-1:0]   seq_filtered_ctx;
  logic                      seq_emitted;
  logic        [CTX_W-1:0]   seq_emitted_ctx;
  logic                      seq_rd_issue;
  logic        [SLOT_W-1:0]  seq_rd_issue_slot;
  logic                      seq_rd_done;
  logic        [SLOT_W-1:0]  seq_rd_done_slot;
  logic                      seq_ack_valid;
  dma_wr_ack_t               seq_ack;

  vtnr_seq_props u_seq (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_cfg               (seq_cfg),
      .i_enable            (1'b1),
      .i_commit_pending    (seq_commit_pending),
      .i_flush_pending     (seq_flush_pending),
      .i_sof_req           (seq_sof_req),
      .i_sof_steer         (seq_sof_steer),
      .i_frame_end         (seq_frame_end),
      .i_frame_end_ctx     (seq_frame_end_ctx),
      .i_frame_malformed   (seq_frame_malformed),
      .i_extra_lines       (seq_extra_lines),
      .i_row_done          (1'b0),
      .i_row               ('0),
      .i_bsum_valid        (1'b0),
      .i_bsum              ('0),
      .i_desc_ready        (1'b1),
      .i_scene_cut_valid   (seq_cut_valid),
      .i_scene_cut_ctx     (seq_cut_ctx),
      .i_scene_cut         (seq_cut),
      .i_frame_filtered    (seq_filtered),
      .i_frame_filtered_ctx(seq_filtered_ctx),
      .i_frame_emitted     (seq_emitted),
      .i_frame_emitted_ctx (seq_emitted_ctx),
      .i_rd_issue          (seq_rd_issue),
      .i_rd_issue_slot     (seq_rd_issue_slot),
      .i_rd_done           (seq_rd_done),
      .i_rd_done_slot      (seq_rd_done_slot),
      .i_rd_err_valid      (1'b0),
      .i_rd_err            ('0),
      .i_wr_ack_valid      (seq_ack_valid),
      .i_wr_ack            (seq_ack)
  );

  // tile slots at 8 slots and 4 handles, with a fill unit that answers in order
  localparam int unsigned CACHE_TILES_SMALL = 8;
  localparam int unsigned CACHE_HANDLES_SMALL = 4;
  localparam int unsigned CACHE_INDEX_W = $clog2(CACHE_TILES_SMALL / CACHE_BANKS);

  logic                                                     cache_take;
  logic                                                     cache_walk_valid;
  logic                    [SLOT_W-1:0]                     cache_walk_slot;
  vtnr_cache_pkg::window_t                                  cache_walk_window;
  logic                                                     cache_fill_ready;
  logic                                                     cache_beat_valid;
  logic                                                     cache_beat_bank;
  logic                    [CACHE_INDEX_W-1:0]              cache_beat_index;
  logic                                                     cache_done_valid;
  logic                                                     cache_release_valid;
  logic                                                     cache_alloc_valid;
  logic                    [SLOT_W-1:0]                     cache_alloc;
  logic                    [1:0][1:0]                       cache_look_handle;
  logic                    [1:0][CACHE_BANKS-1:0][CACHE_INDEX_W-1:0] cache_tile_index;

  vtnr_cache_slots_props #(
      .TILES  (CACHE_TILES_SMALL),
      .HANDLES(CACHE_HANDLES_SMALL)
  ) u_cache (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_take            (cache_take),
      .i_walk_valid      (cache_walk_valid),
      .i_walk_ctx        ('0),
      .i_walk_slot       (cache_walk_slot),
      .i_walk_window     (cache_walk_window),
      .i_fill_ready      (cache_fill_ready),
      .i_beat_valid      (cache_beat_valid),
      .i_beat_bank       (cache_beat_bank),
      .i_beat_index      (cache_beat_index),
      .i_done_valid      (cache_done_valid),
      .i_done_poison     (1'b0),
      .i_release_valid   (cache_release_valid),
      .i_slot_alloc_valid(cache_alloc_valid),
      .i_slot_alloc      (cache_alloc),
      .i_look_handle     (cache_look_handle),
      .i_tile_index      (cache_tile_index)
  );

  // ===========================================================================
  // Random drive
  // ===========================================================================

  int unsigned busy_pct;
  int unsigned ready_pct;
  logic        front_taken = 1'b0;
  logic        refine_freed = 1'b0;
  logic        load_taken = 1'b0;
  int unsigned lb_owed = 0;
  int unsigned cache_owed = 0;
  int unsigned loads = 0;

  // refills in the order the slots queued them
  logic [CACHE_INDEX_W:0] fill_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_queue.delete();
    end else begin
      if (cache_done_valid) void'(fill_queue.pop_front());
      if (u_cache.o_fill_valid && cache_fill_ready) begin
        fill_queue.push_back({u_cache.o_fill_bank, u_cache.o_fill_index});
      end
    end
  end

  // per context: ended, cut decided, filtered, sent; rows acknowledged per writer
  logic [NUM_CTX-1:0]                       ctx_ended;
  logic [NUM_CTX-1:0]                       ctx_cut_sent;
  logic [NUM_CTX-1:0]                       ctx_filtered;
  logic [NUM_CTX-1:0]                       ctx_emitted;
  int unsigned                              ctx_acks    [NUM_CTX][NUM_WR];
  int unsigned                              slot_reads  [NUM_SLOTS];
  logic                                     seq_open = 1'b0;
  logic        [CTX_W-1:0]                  seq_open_ctx = '0;
  int unsigned                              seq_open_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_open     <= 1'b0;
      ctx_ended    <= '0;
      ctx_cut_sent <= '0;
      ctx_filtered <= '0;
      ctx_emitted  <= '0;
      foreach (ctx_acks[c, w]) ctx_acks[c][w] <= 0;
      foreach (slot_reads[i]) slot_reads[i] <= 0;
    end else begin
      if (u_seq.o_sof_grant) begin
        seq_open        <= 1'b1;
        seq_open_ctx    <= u_seq.o_sof_ctx;
        seq_open_cycles <= 0;
        ctx_ended[u_seq.o_sof_ctx]    <= 1'b0;
        ctx_cut_sent[u_seq.o_sof_ctx] <= 1'b0;
        ctx_filtered[u_seq.o_sof_ctx] <= 1'b0;
        ctx_emitted[u_seq.o_sof_ctx]  <= 1'b0;
        for (int w = 0; w < NUM_WR; w++) ctx_acks[u_seq.o_sof_ctx][w] <= 0;
      end else begin
        seq_open_cycles <= seq_open_cycles + 1;
      end
      if (seq_frame_end) begin
        seq_open                     <= 1'b0;
        ctx_ended[seq_frame_end_ctx] <= 1'b1;
      end
      if (seq_cut_valid) ctx_cut_sent[seq_cut_ctx] <= 1'b1;
      if (seq_filtered) ctx_filtered[seq_filtered_ctx] <= 1'b1;
      if (seq_emitted) ctx_emitted[seq_emitted_ctx] <= 1'b1;
      if (seq_ack_valid) ctx_acks[seq_ack.ctx][seq_ack.requester] <= ctx_acks[seq_ack.ctx][seq_ack.requester] + 1;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        slot_reads[i] <= slot_reads[i] + 32'(seq_rd_issue && seq_rd_issue_slot == SLOT_W'(i)) -
                         32'(seq_rd_done && seq_rd_done_slot == SLOT_W'(i));
      end
    end
  end

  // handshakes seen at the clock edge
  always @(posedge clk) begin
    front_taken  <= front_desc_valid && u_front.o_desc_ready;
    refine_freed <= u_refine.o_slot_free;
    load_taken   <= load_desc_valid && u_load.o_desc_ready;
    if (!rst_n) begin
      lb_owed    <= 0;
      cache_owed <= 0;
    end else begin
      lb_owed <= lb_owed + 32'(u_load.o_lb_req_valid && load_lb_ready && !u_load.o_lb_req.write) -
                 32'(load_lb_rsp_valid);
      cache_owed <= cache_owed + 32'(u_load.o_cache_req_valid && load_cache_ready) -
                    32'(load_cache_rsp_valid);
    end
    if (rst_n && load_take) begin
      loads <= loads + 1;
    end
  end

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic new_phase();
    busy_pct  = $urandom_range(30, 100);
    ready_pct = $urandom_range(20, 100);
  endtask

  // level offsets are zero, at the ends of their range, or anywhere in it
  function automatic logic signed [LEVEL_W-1:0] level();
    case ($urandom_range(0, 3))
      0:       return '0;
      1:       return LEVEL_W'(17'h0FFFF);
      2:       return -LEVEL_W'(17'h0FFFF);
      default: return LEVEL_W'($urandom_range(0, 2 * 65535) - 65535);
    endcase
  endfunction

  // pixels crowd together or sit at the ends, so ties and the top value occur
  function automatic logic [PIXEL_W-1:0] pixel();
    case ($urandom_range(0, 3))
      0:       return PIXEL_W'($urandom_range(0, 3));
      1:       return PIXEL_W'(16'hFFFF - $urandom_range(0, 3));
      2:       return PIXEL_W'(16'h8000 + $urandom_range(0, 2));
      default: return PIXEL_W'($urandom);
    endcase
  endfunction

  function automatic logic [RANGE_W-1:0] range_pick();
    return RANGE_W'($urandom_range(MIN_RANGE, MAX_RANGE));
  endfunction

  function automatic vec_comp_t comp_within(input logic [RANGE_W-1:0] range);
    int limit;
    limit = 4 * int'(range);
    if (chance(30)) return chance(50) ? VEC_W'(limit) : VEC_W'(-limit);
    return VEC_W'($urandom_range(0, 2 * limit) - limit);
  endfunction

  task automatic drive_idle();
    med_advance        = 1'b0;
    med_valid          = 1'b0;
    med_cur            = '0;
    med_cand           = '0;
    med_cand_valid     = '0;
    fine_start         = 1'b0;
    fine_search        = '0;
    fine_first_mask    = '0;
    fine_offset        = '0;
    front_desc_valid   = 1'b0;
    front_desc         = '0;
    front_query_ready  = 1'b0;
    front_query_failed = 1'b0;
    front_entry        = '0;
    front_post_ready   = '0;
    front_post_handle  = '0;
    front_item_ready   = 1'b0;
    refine_ready       = '0;
    refine_offset      = '0;
    refine_cur_wr      = 1'b0;
    refine_window_wr   = '0;
    refine_desc_ready  = 1'b0;
    load_desc_valid    = 1'b0;
    load_take          = 1'b0;
    load_lb_ready      = 1'b0;
    load_lb_rsp_valid  = 1'b0;
    load_cache_ready   = 1'b0;
    load_cache_rsp_valid = 1'b0;
    seq_commit_pending   = 1'b0;
    seq_flush_pending    = 1'b0;
    seq_sof_req          = 1'b0;
    seq_sof_steer        = '0;
    seq_next_steer       = '0;
    seq_frame_end        = 1'b0;
    seq_frame_end_ctx    = '0;
    seq_frame_malformed  = 1'b0;
    seq_extra_lines      = 1'b0;
    seq_cut_valid        = 1'b0;
    seq_cut_ctx          = '0;
    seq_cut              = 1'b0;
    seq_filtered         = 1'b0;
    seq_filtered_ctx     = '0;
    seq_emitted          = 1'b0;
    seq_emitted_ctx      = '0;
    seq_rd_issue         = 1'b0;
    seq_rd_issue_slot    = '0;
    seq_rd_done          = 1'b0;
    seq_rd_done_slot     = '0;
    seq_ack_valid        = 1'b0;
    seq_ack              = '0;
    cache_take           = 1'b0;
    cache_walk_valid     = 1'b0;
    cache_fill_ready     = 1'b0;
    cache_beat_valid     = 1'b0;
    cache_done_valid     = 1'b0;
    cache_release_valid  = 1'b0;
    cache_alloc_valid    = 1'b0;
  endtask

  task automatic drive_median();
    med_advance = chance(busy_pct);
    med_valid   = chance(80);
    med_cur     = pixel();
    if (chance(2)) med_mean = !med_mean;
    for (int i = 0; i < NUM_REFS; i++) begin
      med_cand[i] = pixel();
    end
    med_cand_valid = NUM_REFS'($urandom);
  endtask

  // a block starts only while the search is idle, centred within its range
  task automatic drive_fine();
    fine_start = u_fine.o_idle && chance(busy_pct);
    fine_search.block16 = chance(50);
    fine_search.range = range_pick();
    fine_search.cx = CENTRE_W'($urandom_range(0, 2 * fine_search.range) - fine_search.range);
    fine_search.cy = CENTRE_W'($urandom_range(0, 2 * fine_search.range) - fine_search.range);
    if (chance(30)) fine_search.cx = CENTRE_W'(fine_search.range);
    if (chance(30)) fine_search.cy = -CENTRE_W'(fine_search.range);
    fine_first_mask = grid_mask(full_ok(fine_search.cx, fine_search.range),
                                full_ok(fine_search.cy, fine_search.range));
    for (int j = 0; j < WIN_SIDE; j++) begin
      for (int i = 0; i < WIN_SIDE; i++) begin
        fine_window[j][i] = pixel();
      end
    end
    for (int j = 0; j < MAX_BLOCK; j++) begin
      for (int i = 0; i < MAX_BLOCK; i++) begin
        fine_current[j][i] = pixel();
      end
    end
    fine_offset = level();
  endtask

  // the context table holds one legal range a context for the whole run
  task automatic set_contexts();
    for (int c = 0; c < NUM_CTX; c++) begin
      front_ctx_table[c]                  = '0;
      front_ctx_table[c].valid            = 1'b1;
      front_ctx_table[c].cfg.width        = DIM_W'(256);
      front_ctx_table[c].cfg.height       = DIM_W'(256);
      front_ctx_table[c].cfg.block16      = chance(50);
      front_ctx_table[c].cfg.search_range = range_pick();
      front_ctx_table[c].ref_avail[0]     = chance(80);
      front_ctx_table[c].num_refs         = 3'($urandom_range(0, NUM_REFS));
      for (int k = 0; k < NUM_REFS; k++) begin
        front_ctx_table[c].ref_avail[k] = (3'(k) < front_ctx_table[c].num_refs);
      end
    end
    load_ctx_table     = front_ctx_table;
    for (int c = 0; c < NUM_CTX; c++) begin
      load_ctx_table[c].cfg.angles = ANGLES_W'($urandom_range(1, MAX_ANGLES));
    end
    seq_cfg            = seq_cfg_pick();
    seq_commit_pending = 1'b1;
  endtask

  function automatic desc_t front_block();
    desc_t desc;
    desc        = '0;
    desc.ctx    = CTX_W'($urandom_range(0, NUM_CTX - 1));
    desc.bx     = BX_W'($urandom_range(0, 15));
    desc.by     = BY_W'($urandom_range(0, 15));
    desc.coarse = '{x: VEC_W'($urandom_range(0, 8) - 4), y: VEC_W'($urandom_range(0, 8) - 4)};
    desc.centre = centre_pick(front_ctx_table[desc.ctx].cfg.search_range);
    for (int k = 0; k < NUM_REFS; k++) begin
      desc.vec[k] = '{x: VEC_W'($urandom), y: VEC_W'($urandom)};
    end
    desc.coarse_lost = chance(10);
    desc.v1_lost     = desc.coarse_lost || chance(10);
    desc.failed[0]   = desc.v1_lost || chance(5);
    return desc;
  endfunction

  // a fine-search centre within the range, often on its edge
  function automatic vec_t centre_pick(logic [RANGE_W-1:0] range);
    vec_t centre;
    int   limit;
    limit    = int'(range);
    centre.x = VEC_W'($urandom_range(0, 2 * limit) - limit);
    centre.y = VEC_W'($urandom_range(0, 2 * limit) - limit);
    if (chance(20)) centre.x = VEC_W'(limit);
    if (chance(20)) centre.y = VEC_W'(-limit);
    return centre;
  endfunction

  // a descriptor stays put until the front takes it
  task automatic drive_front();
    if (!front_desc_valid || front_taken) begin
      front_desc_valid = chance(busy_pct);
      front_desc       = front_block();
    end
    front_query_ready  = chance(ready_pct);
    front_query_failed = chance(10);
    front_entry.valid  = 3'($urandom);
    for (int k = 0; k < 3; k++) begin
      front_entry.vec[k] = '{x: VEC_W'($urandom), y: VEC_W'($urandom)};
    end
    front_post_ready  = REFINED'($urandom);
    front_post_handle = {REFINED{HANDLE_W'($urandom)}};
    front_item_ready  = chance(ready_pct);
  endtask

  // answers come in request order, and a loaded block is taken at random
  task automatic drive_load();
    if (!load_desc_valid || load_taken) begin
      load_desc_valid = chance(busy_pct);
      load_desc       = front_block();
      load_desc.coarse = '{x: VEC_W'($urandom_range(0, 16) - 8), y: VEC_W'($urandom_range(0, 16) - 8)};
      load_desc.centre = centre_pick(load_ctx_table[load_desc.ctx].cfg.search_range);
      load_desc.posted[0] = 1'b1;
    end
    load_take            = u_load.o_done && chance(ready_pct);
    load_lb_ready        = chance(ready_pct);
    load_lb_rsp_valid    = (lb_owed != 0) && chance(70);
    load_lb_rsp_data     = {(WORD_W / 32) {$urandom}};
    load_cache_ready     = chance(ready_pct);
    load_cache_rsp_valid = (cache_owed != 0) && chance(70);
    load_cache_rsp       = '0;
    for (int i = 0; i < SEG_PIXELS; i++) load_cache_rsp.pixels[i] = pixel();
  endtask

  // a legal register set: 64 x 64 frames, slots 4 MB apart
  function automatic cfg_t seq_cfg_pick();
    cfg_t cfg;
    cfg              = '0;
    cfg.width        = DIM_W'(64);
    cfg.height       = DIM_W'(64);
    cfg.depth        = DEPTH_8;
    cfg.block16      = 1'b1;
    cfg.search_range = range_pick();
    cfg.hist_depth   = chance(70) ? 3'd5 : 3'($urandom_range(1, 5));
    cfg.excl_mult    = 8'd48;
    cfg.cut_fraction = 8'd128;
    cfg.weight       = 9'd256;
    cfg.angles       = chance(50) ? ANGLES_W'(1) : ANGLES_W'($urandom_range(2, MAX_ANGLES));
    for (int i = 0; i < NUM_SLOTS; i++) cfg.slot_base[i] = PAGE_W'((i + 1) * 1024);
    return cfg;
  endfunction

  function automatic logic seq_tag_live(int c);
    return u_seq.o_ctx_table[c].valid && !(seq_open && seq_open_ctx == CTX_W'(c)) &&
        !(u_seq.o_sof_grant && u_seq.o_sof_ctx == CTX_W'(c));
  endfunction

  task automatic drive_seq();
    int unsigned c;
    int unsigned w;
    int unsigned s;
    int unsigned k;

    // registers and flushes, each held until taken
    if (u_seq.o_commit_taken) seq_commit_pending = 1'b0;
    if (!seq_commit_pending && chance(1) && chance(20)) begin
      seq_cfg            = seq_cfg_pick();
      seq_commit_pending = 1'b1;
    end
    if (u_seq.o_flush_taken) seq_flush_pending = 1'b0;
    if (!seq_flush_pending && chance(1) && chance(10)) seq_flush_pending = 1'b1;

    // input stage: a request is held until its grant, a frame ends in time
    // mostly the next index of the cycle, sometimes a break or one out of range
    if (u_seq.o_sof_grant) begin
      seq_sof_req    = 1'b0;
      seq_next_steer = (32'(seq_sof_steer) + 1 >= 32'(u_seq.o_ctx_table[u_seq.o_sof_ctx].cfg.angles))
          ? '0 : seq_sof_steer + 1'b1;
    end else if (!seq_open && !seq_sof_req && chance(20)) begin
      seq_sof_req   = 1'b1;
      seq_sof_steer = chance(90) ? seq_next_steer : STEER_W'($urandom_range(0, 7));
    end
    seq_frame_end       = seq_open && !u_seq.o_sof_grant && seq_open_cycles > 4 && chance(20);
    seq_frame_end_ctx   = seq_open_ctx;
    seq_frame_malformed = chance(5);
    seq_extra_lines     = !seq_open && chance(1) && chance(20);

    // pipeline: a cut decision, filtering and sending after the frame ends
    c                = $urandom_range(0, NUM_CTX - 1);
    seq_cut_valid    = seq_tag_live(c) && ctx_ended[c] && !ctx_cut_sent[c] && chance(30);
    seq_cut_ctx      = CTX_W'(c);
    seq_cut          = chance(5);
    c                = $urandom_range(0, NUM_CTX - 1);
    seq_filtered     = seq_tag_live(c) && ctx_ended[c] && !ctx_filtered[c] && chance(10);
    seq_filtered_ctx = CTX_W'(c);
    c                = $urandom_range(0, NUM_CTX - 1);
    seq_emitted      = seq_tag_live(c) && ctx_filtered[c] && !ctx_emitted[c] && chance(10);
    seq_emitted_ctx  = CTX_W'(c);

    // writes: each writer acknowledges its rows in order
    c = $urandom_range(0, NUM_CTX - 1);
    w = $urandom_range(0, NUM_WR - 1);
    seq_ack               = '0;
    seq_ack.requester     = 2'(w);
    seq_ack.ctx           = CTX_W'(c);
    seq_ack.slot          = u_seq.o_ctx_table[c].slot;
    seq_ack.row           = BY_W'(ctx_acks[c][w]);
    seq_ack.row_last      = 1'b1;
    seq_ack_valid         = u_seq.o_ctx_table[c].valid && !(u_seq.o_sof_grant && u_seq.o_sof_ctx == CTX_W'(c)) &&
        (ctx_acks[c][w] < 32'(u_seq.o_ctx_table[c].geom.blocks_y)) && chance(20);

    // reads of a held reference, each answered later
    c = $urandom_range(0, NUM_CTX - 1);
    k = $urandom_range(0, NUM_REFS - 1);
    s = 32'(u_seq.o_ctx_table[c].ref_slot[k]);
    seq_rd_issue      = u_seq.held_r[c] && u_seq.o_ctx_table[c].valid &&
        u_seq.o_ctx_table[c].ref_avail[k] && slot_reads[s] < MAX_RD_OUTSTANDING && chance(30);
    seq_rd_issue_slot = SLOT_W'(s);
    s = $urandom_range(0, NUM_SLOTS - 1);
    seq_rd_done      = slot_reads[s] != 0 && chance(30);
    seq_rd_done_slot = SLOT_W'(s);
  endtask

  // windows overlap on a few strips and rows, so slots are shared and reused
  function automatic logic cache_slot_idle(int slot);
    if ((u_cache.u_slots.walk_active_r && 32'(u_cache.u_slots.walk_slot_r) == slot) ||
        (cache_walk_valid && 32'(cache_walk_slot) == slot) ||
        (u_cache.u_slots.t1_valid_r && 32'(u_cache.u_slots.t1_tag_r.slot) == slot) ||
        (u_cache.u_slots.t2_valid_r && 32'(u_cache.u_slots.t2_tag_r.slot) == slot)) begin
      return 1'b0;
    end
    for (int b = 0; b < CACHE_BANKS; b++) begin
      for (int i = 0; i < CACHE_TILES_SMALL / CACHE_BANKS; i++) begin
        if (u_cache.u_slots.state_r[b][i] != vtnr_cache_pkg::TILE_EMPTY &&
            32'(u_cache.u_slots.tag_r[b][i].slot) == slot &&
            (u_cache.u_slots.pin_r[b][i] != '0 ||
             u_cache.u_slots.state_r[b][i] == vtnr_cache_pkg::TILE_PENDING)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  task automatic drive_cache();
    int unsigned slot;
    cache_take = !u_cache.o_table_full && chance(busy_pct / 2);
    if (!cache_walk_valid || u_cache.o_walk_ready) begin
      cache_walk_valid              = (u_cache.unwalked_r != 0) && chance(busy_pct);
      cache_walk_slot               = SLOT_W'($urandom_range(0, 2));
      cache_walk_window.first_strip = STRIP_W'($urandom_range(0, 3));
      cache_walk_window.first_row   = vtnr_cache_pkg::TILE_ROW_W'($urandom_range(0, 3));
      cache_walk_window.last_strip  = 2'($urandom_range(0, 1));
      cache_walk_window.last_row    = 2'($urandom_range(0, 1));
    end
    if (!cache_release_valid || u_cache.o_release_ready) begin
      cache_release_valid = (u_cache.unreleased_r > 1 || (u_cache.unreleased_r != 0 && chance(5)))
          && chance(busy_pct);
    end
    cache_fill_ready = chance(ready_pct);
    cache_beat_valid = (fill_queue.size() != 0) && chance(60);
    if (fill_queue.size() != 0) begin
      {cache_beat_bank, cache_beat_index} = fill_queue[0];
    end
    cache_done_valid = cache_beat_valid && chance(30);
    slot = $urandom_range(0, 2);
    cache_alloc_valid = cache_slot_idle(slot) && chance(2);
    cache_alloc       = SLOT_W'(slot);
    cache_look_handle = 4'($urandom);
    cache_tile_index  = 8'($urandom);
  endtask

  // one slot is offered at a time and held until the refinement frees it
  task automatic drive_refine();
    logic [RANGE_W-1:0] range;
    refine_desc_ready = chance(ready_pct);
    refine_cur_wr     = chance(50);
    refine_cur_line   = 4'($urandom);
    for (int i = 0; i < STRIP_PIXELS; i++) refine_cur_data[i] = pixel();
    refine_window_wr = REFINED'($urandom);
    for (int index = 0; index < REFINED; index++) begin
      refine_window_line[index] = 5'($urandom_range(0, COMP_WINDOW - 1));
      for (int i = 0; i < SEG_PIXELS; i++) refine_window_data[index][i] = pixel();
    end
    if (refine_freed) begin
      refine_ready = '0;
    end
    if (refine_ready == '0 && chance(busy_pct)) begin
      range          = range_pick();
      refine_range   = range;
      refine_refs    = 3'($urandom_range(1, REFINED));
      refine_bypass  = chance(10);
      refine_block16 = chance(50);
      refine_desc    = front_block();
      for (int index = 0; index < REFINED; index++) begin
        refine_desc.posted[index+1] = (3'(index) < refine_refs);
        refine_pred[index].x = comp_within(range);
        refine_pred[index].y = comp_within(range);
        refine_low_x[index]  = refine_pred[index].x >>> 2;
        refine_low_y[index]  = refine_pred[index].y >>> 2;
        refine_offset[index] = level();
      end
      refine_ready[u_refine.o_slot_sel] = 1'b1;
    end
  endtask

  // ===========================================================================
  // Checks at the end
  // ===========================================================================

  task automatic check_reached(bit reached, string what);
    if (!reached) begin
      errors++;
      $display("ERROR seed %0d: never reached %s", seed, what);
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    drive_idle();
    new_phase();
    set_contexts();

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned step = 0; step < RUN_CYCLES; step++) begin
      @(negedge clk);
      if (step % PHASE_CYCLES == 0) new_phase();

      // one reset in the middle of traffic, with new context ranges
      rst_n = !(step >= RUN_CYCLES / 2 && step < RUN_CYCLES / 2 + RESET_CYCLES);
      if (!rst_n) begin
        drive_idle();
        set_contexts();
        continue;
      end

      drive_median();
      drive_fine();
      drive_front();
      drive_refine();
      drive_load();
      drive_seq();
      drive_cache();
    end

    // stop under reset, so no handshake is left open
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    @(negedge clk);

    errors += u_median.failures + u_fine.failures + u_front.failures + u_refine.failures +
        u_load.failures + u_seq.failures + u_cache.failures;
    check_reached(u_median.even_medians > 100, "even-count medians");
    check_reached(u_median.odd_medians > 100, "odd-count medians");
    check_reached(u_median.means > 100, "means");
    check_reached(u_median.mode_changes > 5, "changes between median and mean");
    check_reached(u_fine.edge_candidates > 10, "fine candidates at the range edge");
    check_reached(u_front.edge_preds > 10, "predictors at the range edge");
    check_reached(u_refine.skipped > 10, "refinement candidates skipped by the mask");
    check_reached(u_refine.costs > 100, "refinement costs");
    check_reached(u_refine.written > 100, "refined blocks written");
    check_reached(u_fine.results > 100, "fine search results");
    check_reached(loads > 100, "loaded fine blocks");
    check_reached(u_seq.reuses > 10, "slot reuse by the sequencer");
    check_reached(u_seq.full_refs > 5, "frames with four references");
    check_reached(u_cache.shared_pins > 10, "tile slots pinned by two handles");
    check_reached(u_cache.releases > 100, "released windows");

    $display("seed %0d: medians %0d %0d, fine edges %0d, front items %0d, refine costs %0d", seed,
             u_median.even_medians, u_median.odd_medians, u_fine.edge_candidates, u_front.items,
             u_refine.costs);
    $display("seed %0d: loads %0d, slot reuses %0d, four-reference frames %0d", seed, loads,
             u_seq.reuses, u_seq.full_refs);
    $display("seed %0d: fine results %0d, refined blocks written %0d", seed, u_fine.results,
             u_refine.written);
    $display("seed %0d: shared pins %0d, released windows %0d", seed, u_cache.shared_pins,
             u_cache.releases);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
