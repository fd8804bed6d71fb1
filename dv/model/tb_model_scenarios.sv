// =============================================================================
// tb_model_scenarios.sv : reference model against hand-derived outcomes
// =============================================================================

module tb_model_scenarios;
  import vtnr_model_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned SIZE = 64;

  logic        clk = 1'b0;
  int unsigned cycles = 0;
  int unsigned seed = 1;
  int unsigned errors = 0;
  string       scenario = "";

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles in %s", cycles, scenario);
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  typedef int unsigned image_t[];

  function automatic void expect_int(string what, longint got, longint want);
    if (got == want) return;
    errors++;
    $display("ERROR %s seed %0d: %s expected %0d got %0d", scenario, seed, what, want, got);
  endfunction

  function automatic vtnr_model_cfg base_cfg();
    vtnr_model_cfg cfg = new();
    cfg.width      = SIZE;
    cfg.height     = SIZE;
    cfg.depth_code = 0;
    cfg.block16    = 1'b1;
    cfg.hist_depth = 5;
    cfg.weight     = 256;
    foreach (cfg.slot_base[s]) cfg.slot_base[s] = 64'h2_0000_0000 + 64'h4_0000 * s;
    return cfg;
  endfunction

  function automatic image_t noise_image(int unsigned width, int unsigned height,
                                         int unsigned mask);
    image_t image = new[width * height];
    foreach (image[i]) image[i] = $urandom() & mask;
    return image;
  endfunction

  // smooth texture with a little fixed grain, shifted by whole pixels
  function automatic image_t texture_image(int unsigned width, int unsigned height, int shift_x,
                                           int shift_y, int unsigned salt);
    image_t image = new[width * height];
    real    u;
    real    v;
    int     grain;
    for (int y = 0; y < int'(height); y++) begin
      for (int x = 0; x < int'(width); x++) begin
        u = real'(x - shift_x);
        v = real'(y - shift_y);
        grain = ((x - shift_x) * 7 + (y - shift_y) * 13 + int'(salt)) & 7;
        image[y*width+x] = int'(120.0 + 50.0 * $sin(u / 5.0 + salt) * $cos(v / 7.0) +
                                40.0 * $sin((u + v) / 11.0)) + grain;
      end
    end
    return image;
  endfunction

  task automatic send_frame(vtnr_model model, image_t image, int unsigned width,
                            int unsigned height);
    for (int y = 0; y < int'(height); y++) begin
      @(posedge clk);
      for (int x = 0; x < int'(width); x++)
      model.push_beat(16'(image[y*width+x]), x == 0 && y == 0, x == int'(width) - 1);
    end
  endtask

  function automatic vtnr_model_frame pop(vtnr_model model);
    vtnr_model_frame f;
    if (!model.pop_frame(f)) begin
      errors++;
      $display("ERROR %s seed %0d: no frame ready", scenario, seed);
      f = new();
      f.cfg = new();
    end
    return f;
  endfunction

  function automatic vtnr_model start(vtnr_model_cfg cfg);
    vtnr_model model = new();
    model.write_live(cfg);
    model.write_commit();
    model.write_enable(1'b1);
    return model;
  endfunction

  // ===========================================================================
  // Commit check
  // ===========================================================================

  task automatic commit_check();
    vtnr_model       model = new();
    vtnr_model_cfg   cfg = base_cfg();
    vtnr_model_frame f;
    image_t          image = noise_image(SIZE, SIZE, 32'hFF);

    scenario = "commit";
    model.write_enable(1'b1);

    // the reset set has every slot at 0, so it overlaps and is refused
    model.write_commit();
    model.push_beat(16'h12, 1'b1, 1'b0);
    expect_int("refused reset set", model.last_commit_refused(), 1);
    expect_int("start without a committed set counted", model.unexpected_beats, 1);
    expect_int("frames begun", model.frames_begun(), 0);

    model.write_live(cfg);
    model.write_commit();
    send_frame(model, image, SIZE, SIZE);
    f = pop(model);
    expect_int("accepted set", model.last_commit_refused(), 0);
    expect_int("frame 0 events", f.events, 7'h01);

    // refused width keeps the previous set, and CONFIG_ERR belongs to the frame
    cfg.width = 63;
    model.write_live(cfg);
    model.write_commit();
    send_frame(model, image, SIZE, SIZE);
    f = pop(model);
    expect_int("width 63 refused", model.last_commit_refused(), 1);
    expect_int("frame 1 width", f.cfg.width, SIZE);
    expect_int("frame 1 events", f.events, 7'h21);
    expect_int("frame 1 references", f.num_refs, 1);

    // slots touching at the committed size pass, overlapping by 4 KB fail
    cfg = base_cfg();
    foreach (cfg.slot_base[s]) cfg.slot_base[s] = 64'h1000_0000 + 64'h4000 * s;
    model.write_live(cfg);
    model.write_commit();
    send_frame(model, image, SIZE, SIZE);
    f = pop(model);
    expect_int("slots 16 KB apart", model.last_commit_refused(), 0);
    expect_int("new bases flush", f.flushed_before, 1);
    foreach (cfg.slot_base[s]) cfg.slot_base[s] = 64'h1000_0000 + 64'h3000 * s;
    model.write_live(cfg);
    model.write_commit();
    send_frame(model, image, SIZE, SIZE);
    f = pop(model);
    expect_int("slots 12 KB apart", model.last_commit_refused(), 1);

    // range, history, weight and the top of the address space
    cfg = base_cfg();
    cfg.search_range = 3;
    model.write_live(cfg);
    model.write_commit();
    send_frame(model, image, SIZE, SIZE);
    expect_int("range 3", model.last_commit_refused(), 1);
    cfg = base_cfg();
    cfg.hist_depth = 6;
    model.write_live(cfg);
    model.write_commit();
    send_frame(model, image, SIZE, SIZE);
    expect_int("history 6", model.last_commit_refused(), 1);
    cfg = base_cfg();
    cfg.weight = 257;
    model.write_live(cfg);
    model.write_commit();
    send_frame(model, image, SIZE, SIZE);
    expect_int("weight 257", model.last_commit_refused(), 1);
    cfg = base_cfg();
    cfg.slot_base[5] = 64'hFF_FFFF_F000;
    model.write_live(cfg);
    model.write_commit();
    send_frame(model, image, SIZE, SIZE);
    expect_int("slot past 2^40", model.last_commit_refused(), 1);
    expect_int("unexpected beats", model.unexpected_beats, 1);
  endtask

  // ===========================================================================
  // History, slots and flush causes
  // ===========================================================================

  task automatic history_rules();
    vtnr_model_cfg cfg = base_cfg();
    vtnr_model model;
    vtnr_model_frame f;
    image_t image = noise_image(SIZE, SIZE, 32'hFF);
    int unsigned want_refs[12] = '{0, 1, 2, 2, 2, 0, 1, 0, 1, 2, 0, 1};
    int unsigned want_list[12] = '{1, 2, 3, 4, 4, 1, 2, 1, 2, 3, 1, 2};

    scenario = "history";
    cfg.hist_depth = 3;
    model = start(cfg);
    for (int n = 0; n < 12; n++) begin
      // frame 5 after FLUSH, 7 after a size change, 10 after a depth change;
      // frame 9 changes only the weight, which keeps the list
      if (n == 5) model.write_flush();
      if (n == 7 || n == 9 || n == 10) begin
        if (n == 7) cfg.height = SIZE + 16;
        if (n == 9) cfg.weight = 100;
        if (n == 10) cfg.depth_code = 1;
        model.write_live(cfg);
        model.write_commit();
      end
      if (n == 7) image = noise_image(SIZE, SIZE + 16, 32'hFF);
      send_frame(model, image, SIZE, n >= 7 ? SIZE + 16 : SIZE);
      f = pop(model);
      expect_int($sformatf("frame %0d number", n), f.frame_num, n);
      expect_int($sformatf("frame %0d slot", n), f.slot, n % 6);
      expect_int($sformatf("frame %0d references", n), f.num_refs, want_refs[n]);
      expect_int($sformatf("frame %0d flushed", n), f.flushed_before, n == 5 || n == 7 || n == 10);
      if (f.num_refs > 0) expect_int($sformatf("frame %0d reference 1", n), f.ref_frame[0], n - 1);
      if (f.num_refs > 1) expect_int($sformatf("frame %0d reference 2", n), f.ref_frame[1], n - 2);
      expect_int($sformatf("frame %0d valid flags", n), f.field_valid[0], (1 << want_refs[n]) - 1);
      expect_int($sformatf("list after frame %0d", n), model.history_length(), want_list[n]);
    end

    // HISTORY 1 never references, even with a full list
    cfg = base_cfg();
    cfg.hist_depth = 1;
    model = start(cfg);
    for (int n = 0; n < 3; n++) begin
      send_frame(model, image, SIZE, SIZE);
      f = pop(model);
      expect_int($sformatf("history 1 frame %0d references", n), f.num_refs, 0);
      expect_int($sformatf("history 1 frame %0d output", n), f.out_pix[77], image[77]);
    end
  endtask

  // ===========================================================================
  // Read and write errors
  // ===========================================================================

  task automatic read_errors();
    vtnr_model_cfg   cfg = base_cfg();
    vtnr_model       model;
    vtnr_model_frame f;
    image_t          images           [4];
    longint unsigned tile;
    int unsigned     a;
    int unsigned     b;
    int unsigned     c;

    scenario = "read errors";
    for (int n = 0; n < 4; n++) images[n] = noise_image(SIZE, SIZE, 32'hFF);
    model = start(cfg);

    // strip 1, tile row 2 of slot 1 holds x 16..31, y 16..23: block 5 at B = 16
    tile  = cfg.slot_base[1] + (1 * SIZE + 16) * 32;
    model.add_read_error(tile + 100, tile + 101, 2);
    for (int n = 0; n < 4; n++) send_frame(model, images[n], SIZE, SIZE);

    f = pop(model);
    f = pop(model);
    expect_int("frame 1 events", f.events, 7'h01);
    f = pop(model);
    expect_int("frame 2 READ_ERR", f.events, 7'h09);
    expect_int("frame 2 failed references", f.read_failed, 4'b0001);
    expect_int("frame 2 first failed block", f.read_fail_block[0], 5);
    for (int blk = 0; blk < 16; blk++) begin
      expect_int($sformatf("frame 2 block %0d valid", blk), f.field_valid[blk], blk < 5 ? 3 : 2);
      expect_int($sformatf("frame 2 block %0d keep", blk), f.keep[blk], blk < 5 ? 3 : 2);
    end

    // block 4 takes the median of three, block 5 averages with frame 0 only
    a = images[2][20*SIZE+3];
    b = images[1][20*SIZE+3];
    c = images[0][20*SIZE+3];
    expect_int("frame 2 pixel (3, 20)", f.out_pix[20*SIZE+3],
               a > b ? (b > c ? b : (a > c ? c : a)) : (a > c ? a : (b > c ? c : b)));
    a = images[2][16*SIZE+16];
    c = images[0][16*SIZE+16];
    expect_int("frame 2 pixel (16, 16)", f.out_pix[16*SIZE+16], (a + c + 1) / 2);

    f = pop(model);
    expect_int("frame 3 failed references", f.read_failed, 4'b0010);
    expect_int("frame 3 first failed block", f.read_fail_block[1], 5);
    expect_int("frame 3 block 15 valid", f.field_valid[15], 4'b0101);
  endtask

  task automatic write_errors();
    vtnr_model_cfg   cfg = base_cfg();
    vtnr_model       model;
    vtnr_model_frame f;
    image_t          image = noise_image(SIZE, SIZE, 32'hFF);

    scenario = "write errors";
    model = start(cfg);

    // strip 2, line 40 of slot 2 lies in block row 2
    model.add_write_error(cfg.slot_base[2] + (2 * SIZE + 40) * 32,
                          cfg.slot_base[2] + (2 * SIZE + 40) * 32 + 1, 3);
    for (int n = 0; n < 4; n++) send_frame(model, image, SIZE, SIZE);

    void'(pop(model));
    void'(pop(model));
    f = pop(model);
    expect_int("frame 2 WRITE_ERR", f.events, 7'h11);
    expect_int("frame 2 failed row", f.write_fail_row, 2);

    // a poisoned tile excludes without a read response, so no READ_ERR
    f = pop(model);
    expect_int("frame 3 events", f.events, 7'h01);
    expect_int("frame 3 failed references", f.read_failed, 4'b0001);
    expect_int("frame 3 first failed block", f.read_fail_block[0], 8);
    expect_int("frame 3 block 7 valid", f.field_valid[7], 4'b0111);
    expect_int("frame 3 block 8 valid", f.field_valid[8], 4'b0110);

    // the slot is clear again once frame 8 writes it
    for (int n = 4; n < 8; n++) send_frame(model, image, SIZE, SIZE);
    model.clear_errors();
    send_frame(model, image, SIZE, SIZE);
    send_frame(model, image, SIZE, SIZE);
    repeat (5) void'(pop(model));
    f = pop(model);
    expect_int("frame 9 events", f.events, 7'h01);
    expect_int("frame 9 failed references", f.read_failed, 4'b0000);
  endtask

  // ===========================================================================
  // Motion and scene cut
  // ===========================================================================

  task automatic motion();
    vtnr_model_cfg   cfg = base_cfg();
    vtnr_model       model;
    vtnr_model_frame f;
    int unsigned     exact;

    scenario                 = "motion";
    model                    = new();
    model.estimators_present = 1'b1;
    model.stats_present      = 1'b1;
    model.write_live(cfg);
    model.write_commit();
    model.write_enable(1'b1);

    // Content moves 4 right and 4 up per frame, so v1 = (-16, +16) quarter pixels.
    // A whole decimated pixel is used because a coarse result one decimated pixel
    // off leaves the true vector outside the first fine round.
    for (int n = 0; n < 3; n++)
      send_frame(model, texture_image(SIZE, SIZE, 4 * n, -4 * n, 5), SIZE, SIZE);
    void'(pop(model));
    f = pop(model);
    exact = 0;
    for (int by = 1; by < 3; by++) begin
      for (int bx = 1; bx < 3; bx++) begin
        if ($signed(
                f.field_vx[by*4+bx][0]
            ) == -16 && $signed(
                f.field_vy[by*4+bx][0]
            ) == 16 && f.sad[by*4+bx][0] == 0)
          exact++;
      end
    end
    if ($test$plusargs("debug"))
      foreach (f.sad[blk])
        $display(
            "block %0d vector (%0d, %0d) sad %0d dev %0d",
            blk,
            $signed(
                f.field_vx[blk][0]
            ),
            $signed(
                f.field_vy[blk][0]
            ),
            f.sad[blk][0],
            f.block_dev[blk]
        );
    expect_int("frame 1 inner blocks at (-16, 16) with zero SAD", exact, 4);
    expect_int("frame 1 statistics count", f.stats[70], 16);
    expect_int("frame 1 statistics frame number", f.stats[69][31:16], 1);
    expect_int("frame 1 events", f.events, 7'h41);

    // composition predicts v1 plus frame 1's own vector for frame 2's second reference
    f = pop(model);
    expect_int("frame 2 inner vector x to frame 0", $signed(f.field_vx[5][1]), -32);
    expect_int("frame 2 inner vector y to frame 0", $signed(f.field_vy[5][1]), 32);
    expect_int("frame 2 inner SAD to frame 0", f.sad[5][1], 0);
  endtask

  task automatic scene_cut();
    vtnr_model_cfg   cfg = base_cfg();
    vtnr_model       model;
    vtnr_model_frame f;

    scenario = "scene cut";
    cfg.excl_mult = 4;
    model = new();
    model.estimators_present = 1'b1;
    model.write_live(cfg);
    model.write_commit();
    model.write_enable(1'b1);

    // three frames of one texture, then unrelated noise, then the noise again
    for (int n = 0; n < 3; n++) send_frame(model, texture_image(SIZE, SIZE, 0, 0, 9), SIZE, SIZE);
    send_frame(model, noise_image(SIZE, SIZE, 32'hFF), SIZE, SIZE);
    send_frame(model, texture_image(SIZE, SIZE, 0, 0, 9), SIZE, SIZE);
    send_frame(model, texture_image(SIZE, SIZE, 0, 0, 9), SIZE, SIZE);
    for (int n = 0; n < 3; n++) begin
      f = pop(model);
      expect_int($sformatf("frame %0d scene cut", n), f.scene_cut, 0);
    end
    f = pop(model);
    expect_int("frame 3 scene cut", f.scene_cut, 1);
    expect_int("frame 3 events", f.events, 7'h03);
    f = pop(model);
    expect_int("frame 4 references", f.num_refs, 4);
    expect_int("frame 4 keeps only reference 1 at most", f.keep[6] & 4'b1110, 0);
    f = pop(model);
    expect_int("frame 5 references", f.num_refs, 2);
    expect_int("frame 5 second reference", f.ref_frame[1], 3);
  endtask

  // ===========================================================================
  // Search windows and failed references
  // ===========================================================================

  function automatic vtnr_model motion_model(vtnr_model_cfg cfg);
    vtnr_model model = new();
    model.estimators_present = 1'b1;
    model.stats_present      = 1'b1;
    model.write_live(cfg);
    model.write_commit();
    model.write_enable(1'b1);
    return model;
  endfunction

  // One failed byte at the end of decimated line 10 fails the whole line, and
  // the band reaches it from block row 1 at C = 4 and from block row 2 at C = 1.
  task automatic decimated_band();
    vtnr_model_cfg   cfg = base_cfg();
    vtnr_model       model;
    vtnr_model_frame f;
    image_t          image;
    longint unsigned line;
    int unsigned     ranges           [2] = '{16, 4};
    int unsigned     first            [2] = '{16, 32};
    int unsigned     blk;

    scenario       = "decimated band";
    cfg.width      = 256;
    cfg.hist_depth = 2;
    image          = texture_image(256, SIZE, 0, 0, 3);

    // 256 x 64 at 16x16: 8 frame pages, decimated stride 4 beats
    line           = cfg.slot_base[0] + 8 * 4096 + 10 * 4 * 32 + 3 * 32 + 5;
    for (int r = 0; r < 2; r++) begin
      cfg.search_range = ranges[r];
      model = motion_model(cfg);
      model.add_read_error(line, line + 1, 2);
      send_frame(model, image, 256, SIZE);
      send_frame(model, image, 256, SIZE);
      void'(pop(model));
      f = pop(model);
      expect_int($sformatf("range %0d failed references", ranges[r]), f.read_failed, 4'b0001);
      expect_int($sformatf("range %0d first failed block", ranges[r]), f.read_fail_block[0],
                 first[r]);
      expect_int($sformatf("range %0d events", ranges[r]), f.events, 7'h49);
      expect_int($sformatf("range %0d blocks counted", ranges[r]), f.stats[70], first[r]);
      blk = first[r];
      expect_int($sformatf("range %0d compared before", ranges[r]), f.vectors_to_compare(blk - 1),
                 4'b0001);
      expect_int($sformatf("range %0d compared from", ranges[r]), f.vectors_to_compare(blk), 0);
      expect_int($sformatf("range %0d undefined x", ranges[r]), f.field_vx[blk][0], 0);
      expect_int($sformatf("range %0d undefined y", ranges[r]), f.field_vy[blk][0], 0);
    end
  endtask

  // Content moves 7 lines up at range 6, or 15 columns left at range 14, past
  // the range, so the coarse vector is 2 or 4 decimated pixels and the centre
  // is clamped to the range. The window of block 0 then runs to line 24 or
  // column 32, past the last sample any candidate reads (21 or 29), and just
  // meets the tile of lines 24 to 31 or of strip 2.
  task automatic fine_window();
    vtnr_model_cfg   cfg = base_cfg();
    vtnr_model       model;
    vtnr_model_frame f;
    longint unsigned tile;
    int              shift_x;
    int              shift_y;

    scenario       = "fine window";
    cfg.hist_depth = 2;
    for (int axis = 0; axis < 2; axis++) begin
      cfg.search_range = axis == 0 ? 6 : 14;
      tile = cfg.slot_base[0] + (axis == 0 ? 24 : 2 * SIZE) * 32;
      for (int run = 0; run < 2; run++) begin
        model = motion_model(cfg);
        if (run == 1) model.add_read_error(tile + 7, tile + 8, 3);
        for (int n = 0; n < 2; n++) begin
          shift_x = axis == 0 ? 0 : -15 * n;
          shift_y = axis == 0 ? -7 * n : 0;
          send_frame(model, texture_image(SIZE, SIZE, shift_x, shift_y, 2), SIZE, SIZE);
        end
        void'(pop(model));
        f = pop(model);
        if (run == 0) begin
          expect_int($sformatf("axis %0d failed without the error", axis), f.read_failed, 0);
        end else begin
          expect_int($sformatf("axis %0d failed references", axis), f.read_failed, 4'b0001);
          expect_int($sformatf("axis %0d first failed block", axis), f.read_fail_block[0], 0);
        end
      end
    end
  endtask

  // Predictor of reference 2 for block b of frame `cur` from the v1 or its
  // substitute (base_x, base_y), through the field of frame `prev`, whose
  // row failed_row failed.
  function automatic void predictor_of(vtnr_model_frame prev, vtnr_model_frame cur, int b,
                                       int base_x, int base_y, int failed_row, output int pred_x,
                                       output int pred_y);
    int blocks_x = (SIZE + 15) / 16;
    int limit = 4 * int'(cur.cfg.search_range);
    int ex;
    int ey;
    int entry;

    base_x = vtnr_model::clamp(base_x, -limit, limit);
    base_y = vtnr_model::clamp(base_y, -limit, limit);
    ex     = vtnr_model::clamp((b % blocks_x) * 16 + 8 + (base_x >>> 2), 0, SIZE - 1) / 16;
    ey     = vtnr_model::clamp((b / blocks_x) * 16 + 8 + (base_y >>> 2), 0, SIZE - 1) / 16;
    entry  = ey * blocks_x + ex;
    if (ey != failed_row && prev.field_valid[entry][0]) begin
      pred_x = base_x + int'($signed(prev.field_vx[entry][0]));
      pred_y = base_y + int'($signed(prev.field_vy[entry][0]));
    end else begin
      pred_x = 2 * base_x;
      pred_y = 2 * base_y;
    end
    pred_x = vtnr_model::clamp(pred_x, -limit, limit);
    pred_y = vtnr_model::clamp(pred_y, -limit, limit);
  endfunction

  // the vector to reference index 1 lies in the 3 x 3 refinement of pred
  function automatic void expect_refined(vtnr_model_frame cur, int b, int pred_x, int pred_y);
    int vx = $signed(cur.field_vx[b][1]);
    int vy = $signed(cur.field_vy[b][1]);
    expect_int($sformatf("block %0d vector x within 1 of predictor %0d", b, pred_x),
               (vx - pred_x) >= -1 && (vx - pred_x) <= 1, 1);
    expect_int($sformatf("block %0d vector y within 1 of predictor %0d", b, pred_y),
               (vy - pred_y) >= -1 && (vy - pred_y) <= 1, 1);
  endfunction

  // Content moves 4 right and 4 up into frame 1, then 8 right into frame 2,
  // so v1 of frame 2 is (-32, 0) and its true vector to frame 0 (-48, 16).
  // A failed byte in field row 1 of frame 1 fails the whole row. Blocks 4 to
  // 7 look it up and take 2 x v1 = (-64, 0), the other rows v1 plus frame 1's
  // own vector. Reference 1 is excluded from block 4 on. Edge blocks whose v1
  // points into row 1 take 2 x v1 as well.
  task automatic field_band();
    vtnr_model_cfg   cfg = base_cfg();
    vtnr_model       model;
    vtnr_model_frame prev;
    vtnr_model_frame f;
    longint unsigned entry;
    int              shift_x          [3] = '{0, 4, 12};
    int              shift_y          [3] = '{0, -4, -4};
    int              pred_x;
    int              pred_y;

    scenario       = "field band";
    cfg.hist_depth = 3;
    model          = motion_model(cfg);

    // 64 x 64 at 16x16: 2 frame pages and 1 decimated page before the field
    entry          = cfg.slot_base[1] + 3 * 4096 + (1 * 4 + 3) * 16 + 2;
    model.add_read_error(entry, entry + 1, 2);
    for (int n = 0; n < 3; n++)
      send_frame(model, texture_image(SIZE, SIZE, shift_x[n], shift_y[n], 5), SIZE, SIZE);
    void'(pop(model));
    prev = pop(model);
    f    = pop(model);
    expect_int("failed references", f.read_failed, 4'b0001);
    expect_int("first failed block", f.read_fail_block[0], 4);
    expect_int("events", f.events, 7'h49);
    for (int blk = 0; blk < 16; blk++) begin
      expect_int($sformatf("block %0d v1 lost", blk), f.v1_lost[blk], 0);
      expect_int($sformatf("block %0d compared", blk), f.vectors_to_compare(blk),
                 blk < 4 ? 4'b0011 : 4'b0010);
    end
    for (int blk = 0; blk < 16; blk++) begin
      predictor_of(prev, f, blk, f.v1_x[blk], f.v1_y[blk], 1, pred_x, pred_y);
      if (blk >= 5 && blk < 8) begin
        expect_int($sformatf("block %0d predictor x", blk), pred_x, -64);
        expect_int($sformatf("block %0d predictor y", blk), pred_y, 0);
      end
      if ($test$plusargs("debug"))
        $display("block %0d v1 (%0d, %0d) predictor (%0d, %0d) vector (%0d, %0d)", blk, f.v1_x[blk],
                 f.v1_y[blk], pred_x, pred_y, $signed(f.field_vx[blk][1]), $signed(f.field_vy[blk][1]));
      expect_refined(f, blk, pred_x, pred_y);
    end
    for (int blk = 9; blk < 11; blk++) begin
      expect_int($sformatf("block %0d vector x to frame 0", blk), $signed(f.field_vx[blk][1]), -48);
      expect_int($sformatf("block %0d vector y to frame 0", blk), $signed(f.field_vy[blk][1]), 16);
      expect_int($sformatf("block %0d SAD to frame 0", blk), f.sad[blk][1], 0);
    end
  endtask

  // Content moves 4 right and 4 up per frame, so v1 is (-16, 16), the coarse
  // vector (-1, 1) and the fine window of block (bx, by) spans x from
  // 16 bx - 7 to 16 bx + 14 and y from 16 by + 1 to 16 by + 22. One failed
  // read in frame 1, as frame 2's reference 1, loses v1 for:
  //   run 0: tile strip 2, lines 24 to 31, the windows of blocks 6 and 7,
  //          whose substitute is block 5's v1,
  //   run 1: tile strip 0, lines 24 to 31, blocks 4 and 5 at the start of
  //          row 1, whose substitute is 16 x their coarse vector,
  //   run 2: decimated line 11, the band of rows 1 to 3, whose substitute is
  //          zero, so reference 2 is predicted from frame 1's own vector.
  task automatic lost_v1();
    vtnr_model_cfg   cfg = base_cfg();
    vtnr_model       model;
    vtnr_model_frame prev;
    vtnr_model_frame f;
    longint unsigned error_at         [3];
    int              first_lost       [3] = '{6, 4, 4};
    int              last_lost        [3] = '{7, 5, 15};
    int              base_x;
    int              base_y;
    int              pred_x;
    int              pred_y;
    bit              lost;

    scenario       = "lost v1";
    cfg.hist_depth = 3;
    error_at[0]    = cfg.slot_base[1] + (2 * SIZE + 24) * 32 + 5;
    error_at[1]    = cfg.slot_base[1] + 24 * 32 + 5;
    error_at[2]    = cfg.slot_base[1] + 2 * 4096 + 11 * 32 + 5;
    for (int run = 0; run < 3; run++) begin
      model = motion_model(cfg);
      model.add_read_error(error_at[run], error_at[run] + 1, 2);
      for (int n = 0; n < 3; n++)
        send_frame(model, texture_image(SIZE, SIZE, 4 * n, -4 * n, 5), SIZE, SIZE);
      void'(pop(model));
      prev = pop(model);
      f    = pop(model);
      expect_int($sformatf("run %0d failed references", run), f.read_failed, 4'b0001);
      expect_int($sformatf("run %0d first failed block", run), f.read_fail_block[0],
                 first_lost[run]);
      foreach (f.v1_lost[blk]) begin
        lost = blk >= first_lost[run] && blk <= last_lost[run];
        expect_int($sformatf("run %0d block %0d v1 lost", run, blk), f.v1_lost[blk], lost);
        expect_int($sformatf("run %0d block %0d band lost", run, blk), f.coarse_lost[blk],
                   lost && run == 2);
        if (!lost) continue;
        case (run)
          0: begin
            base_x = f.v1_x[5];
            base_y = f.v1_y[5];
          end
          1: begin
            base_x = 16 * f.coarse_x[blk];
            base_y = 16 * f.coarse_y[blk];
          end
          default: begin
            base_x = 0;
            base_y = 0;
          end
        endcase
        predictor_of(prev, f, blk, base_x, base_y, -1, pred_x, pred_y);
        expect_refined(f, blk, pred_x, pred_y);
        expect_int($sformatf("run %0d block %0d index 1 compared", run, blk),
                   f.vectors_to_compare(blk), 4'b0010);
      end

      // inner blocks where the substitute is the true motion match exactly
      if (run < 2) begin
        int blk = run == 0 ? 6 : 5;
        expect_int($sformatf("run %0d block %0d vector x to frame 0", run, blk),
                   $signed(f.field_vx[blk][1]), -32);
        expect_int($sformatf("run %0d block %0d vector y to frame 0", run, blk),
                   $signed(f.field_vy[blk][1]), 32);
        expect_int($sformatf("run %0d block %0d SAD to frame 0", run, blk), f.sad[blk][1], 0);
      end
    end
  endtask

  // Reference 1 lost from block 0 leaves no block available for the cut test,
  // so unrelated content is not a scene cut and nothing is counted.
  task automatic failed_availability();
    vtnr_model_cfg   cfg = base_cfg();
    vtnr_model       model;
    vtnr_model_frame f;
    image_t          noise;

    scenario      = "failed availability";
    cfg.excl_mult = 4;
    noise         = noise_image(SIZE, SIZE, 32'hFF);
    for (int run = 0; run < 2; run++) begin
      model = motion_model(cfg);
      if (run == 1) model.add_read_error(cfg.slot_base[2] + 32, cfg.slot_base[2] + 33, 2);
      for (int n = 0; n < 3; n++) send_frame(model, texture_image(SIZE, SIZE, 0, 0, 9), SIZE, SIZE);
      send_frame(model, noise, SIZE, SIZE);
      repeat (3) void'(pop(model));
      f = pop(model);
      expect_int($sformatf("run %0d scene cut", run), f.scene_cut, run == 0);
      if (run == 1) begin
        expect_int("failed references", f.read_failed, 4'b0001);
        expect_int("first failed block", f.read_fail_block[0], 0);
        expect_int("exclusions of index 0", f.stats[64], 0);
        expect_int("blocks counted", f.stats[70], 0);
      end
    end
  endtask

  // A write error in block row 2 of slot 1 fails decimated lines 8 on, which
  // the band of block row 1 reaches at C = 4, two rows before the first
  // failed tile. A poisoned line carries no read response.
  task automatic failed_slot_band();
    vtnr_model_cfg   cfg = base_cfg();
    vtnr_model       model;
    vtnr_model_frame f;
    image_t          image = texture_image(SIZE, SIZE, 0, 0, 4);

    scenario       = "failed slot band";
    cfg.hist_depth = 3;
    model          = motion_model(cfg);
    model.add_write_error(cfg.slot_base[1] + 40 * 32, cfg.slot_base[1] + 40 * 32 + 1, 2);
    for (int n = 0; n < 3; n++) send_frame(model, image, SIZE, SIZE);
    void'(pop(model));
    f = pop(model);
    expect_int("frame 1 failed row", f.write_fail_row, 2);
    f = pop(model);
    expect_int("failed references", f.read_failed, 4'b0001);
    expect_int("first failed block", f.read_fail_block[0], 4);
    expect_int("events", f.events, 7'h41);
  endtask

  // ===========================================================================
  // Spatial filter
  // ===========================================================================

  // A one-pixel vertical line of 200 on a field of 50, identical in every
  // frame, so the blend returns it unchanged. Along the line k is 256 and
  // the line is kept. With GAIN 0 the binomial gives the line
  // (50 x 256 + 150 x 96 + 128) >> 8 = 106 and its neighbours 88, and at
  // STRENGTH 128 the line is 200 + floor(-11904 / 256) = 153.
  task automatic spatial_settings();
    vtnr_model_cfg   cfg = base_cfg();
    vtnr_model       model;
    vtnr_model_frame f;
    image_t          image = new[SIZE * SIZE];
    int unsigned     line_x = 20;
    int unsigned     want_line [6] = '{200, 106, 153, 153, 200, 200};
    int unsigned     want_side [6] = '{50, 88, 69, 69, 50, 50};
    int unsigned     row;

    scenario = "spatial";
    foreach (image[i]) image[i] = i % SIZE == line_x ? 200 : 50;
    cfg.hist_depth   = 3;
    cfg.sp_enable    = 1'b1;
    cfg.sp_threshold = 0;
    model            = start(cfg);
    for (int n = 0; n < 6; n++) begin
      // frame 1 GAIN 0, frame 2 STRENGTH 128, frame 3 STRENGTH 257 refused,
      // frame 4 ENABLE clear, frame 5 STRENGTH 0
      if (n > 0) begin
        if (n == 1) cfg.sp_gain = 0;
        if (n == 2) cfg.sp_strength = 128;
        if (n == 3) cfg.sp_strength = 257;
        if (n == 4) begin
          cfg.sp_strength = 256;
          cfg.sp_enable   = 1'b0;
        end
        if (n == 5) begin
          cfg.sp_strength = 0;
          cfg.sp_enable   = 1'b1;
        end
        model.write_live(cfg);
        model.write_commit();
      end
      send_frame(model, image, SIZE, SIZE);
      f = pop(model);
      expect_int($sformatf("frame %0d refused", n), model.last_commit_refused(), n == 3);
      expect_int($sformatf("frame %0d events", n), f.events, n == 3 ? 7'h21 : 7'h01);
      expect_int($sformatf("frame %0d references", n), f.num_refs, n < 2 ? n : 2);
      for (int y = 0; y < SIZE; y += 21) begin
        row = y * SIZE;
        expect_int($sformatf("frame %0d line %0d", n, y), f.out_pix[row+line_x], want_line[n]);
        expect_int($sformatf("frame %0d left of line %0d", n, y), f.out_pix[row+line_x-1],
                   want_side[n]);
        expect_int($sformatf("frame %0d right of line %0d", n, y), f.out_pix[row+line_x+1],
                   want_side[n]);
        expect_int($sformatf("frame %0d field %0d", n, y), f.out_pix[row+40], 50);
        expect_int($sformatf("frame %0d before the filter %0d", n, y), f.blend_pix[row+line_x],
                   200);
      end
    end

    // every field at its largest, and STRENGTH past 9 bits wraps to 256
    cfg.sp_strength  = 32'h300;
    cfg.sp_threshold = 32'hFFFF;
    cfg.sp_gain      = 32'hFF;
    model.write_live(cfg);
    model.write_commit();
    send_frame(model, image, SIZE, SIZE);
    f = pop(model);
    expect_int("largest fields refused", model.last_commit_refused(), 0);
    expect_int("STRENGTH wrapped", f.cfg.sp_strength, 256);
    expect_int("line at the largest threshold", f.out_pix[line_x], 106);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);

    commit_check();
    history_rules();
    read_errors();
    write_errors();
    motion();
    scene_cut();
    decimated_band();
    fine_window();
    field_band();
    lost_v1();
    failed_availability();
    failed_slot_band();
    spatial_settings();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
