// =============================================================================
// tb_model_phantoms.sv : model motion accuracy on the accuracy phantoms
// =============================================================================

module tb_model_phantoms;
  import vtnr_model_pkg::*;
  import vtnr_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam real TARGET = 95.0;
  localparam real TARGET_TEST_B16 = 97.1;
  localparam string ZOOM_PATH = "dv/tests/cases/zoom_rotation.hex";
  localparam string FINE_PATH = "dv/tests/cases/fine_texture.hex";

  logic        clk = 1'b0;
  int unsigned cycles = 0;
  int unsigned penalty = vtnr_pkg::PENALTY_RESET;
  int unsigned columns = 8;
  int unsigned errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // ===========================================================================
  // Model runs
  // ===========================================================================

  function automatic vtnr_model new_model(int unsigned width, int unsigned height, bit block16);
    vtnr_model_cfg cfg = new();
    vtnr_model     model = new();

    cfg.width        = width;
    cfg.height       = height;
    cfg.depth_code   = 0;
    cfg.block16      = block16;
    cfg.search_range = 16;
    cfg.hist_depth   = 5;
    cfg.penalty      = penalty;
    foreach (cfg.slot_base[s]) cfg.slot_base[s] = 64'h1_0000_0000 + 64'h40_0000 * s;
    model.estimators_present = 1'b1;
    model.coarse_columns     = columns;
    model.write_live(cfg);
    model.write_commit();
    model.write_enable(1'b1);
    return model;
  endfunction

  task automatic push_frame(vtnr_model model, pix_array_t pix, int unsigned width,
                            int unsigned height, output vtnr_model_frame f);
    for (int y = 0; y < int'(height); y++) begin
      @(posedge clk);
      for (int x = 0; x < int'(width); x++)
      model.push_beat(pix[y*width+x], x == 0 && y == 0, x == int'(width) - 1);
    end
    if (!model.pop_frame(f)) $fatal(1, "no frame from the model");
  endtask

  // mean absolute deviation of the edge-replicated block, times B x B
  function automatic longint block_deviation(vtnr_model_frame f, int bx, int by, int block);
    int     width = int'(f.cfg.width);
    int     height = int'(f.cfg.height);
    longint sum = 0;
    longint dev = 0;
    int     mean;
    int     value;

    for (int j = 0; j < block; j++)
    for (int i = 0; i < block; i++)
    sum += f.stored_pix[vtnr_model::clamp(by*block+j, 0, height-1)*width+
                        vtnr_model::clamp(bx*block+i, 0, width-1)];
    mean = int'((sum + block * block / 2) / (block * block));
    for (int j = 0; j < block; j++)
    for (int i = 0; i < block; i++) begin
      value = f.stored_pix[vtnr_model::clamp(by*block+j, 0, height-1)*width+
                           vtnr_model::clamp(bx*block+i, 0, width-1)];
      dev += value > mean ? value - mean : mean - value;
    end
    return dev;
  endfunction

  function automatic void report(string name, int unsigned hits, int unsigned total, real target,
                                 int unsigned least = 200);
    real   share = 100.0 * hits / (total > 0 ? total : 1);
    string verdict = share >= target ? "met" : "missed";
    $display("RESULT %s penalty %0d columns %0d: %.1f%% (%0d of %0d textured blocks), target %.1f%% %s",
             name, penalty, columns, share, hits, total, target, verdict);
    if (total < least) begin
      errors++;
      $display("ERROR %s: only %0d textured blocks measured", name, total);
    end
  endfunction

  // ===========================================================================
  // Test phantom of top_motion_accuracy_b16 and _b8
  // ===========================================================================

  // The steps and the seed of each block size are those of the top-level
  // test, and the waves are its fixed draws.
  task automatic run_test_phantom(bit block16);
    int               steps_x [$] = '{1, -5, 10, -15, 22, -29, 37, -45, 54, -62};
    int               steps_y [$] = '{-2, 3, -7, 13, -19, 26, -33, 42, -50, 58};
    int unsigned      width = 128;
    int unsigned      height = 96;
    int               block = block16 ? 16 : 8;
    vtnr_model        model = new_model(width, height, block16);
    vtnr_model_frame  f;
    vtnr_motion_scene moving;
    int unsigned      hits = 0;
    int unsigned      total = 0;
    int               true_x;
    int               true_y;
    int               got_x;
    int               got_y;
    int               b;
    int               draws   [$];

    moving = new(width, height, 8, 6, 0.03, 0.12);
    vtnr_motion_scene::accuracy_draws(block16 ? 71 : 72, draws);
    if (draws.size() == 0) $fatal(1, "no fixed draws of the accuracy phantom");
    moving.set_waves(draws, 0.03, 0.12);
    moving.set_steps(steps_x, steps_y);
    for (int n = 0; n <= steps_x.size(); n++) begin
      push_frame(model, moving.next_frame(), width, height, f);
      if (n == 0) continue;
      true_x = moving.truth_x[n];
      true_y = moving.truth_y[n];
      for (int by = 0; by < int'(height) / block; by++) begin
        for (int bx = 0; bx < int'(width) / block; bx++) begin
          b = by * (int'(width) / block) + bx;
          if (block_deviation(f, bx, by, block) < 8 * block * block) continue;
          if (bx * block + (true_x >>> 2) < 0 || by * block + (true_y >>> 2) < 0 ||
              (bx + 1) * block + (true_x >>> 2) >= int'(width) ||
              (by + 1) * block + (true_y >>> 2) >= int'(height))
            continue;
          got_x = $signed(f.field_vx[b][0]);
          got_y = $signed(f.field_vy[b][0]);
          total++;
          if (f.field_valid[b][0] && got_x - true_x >= -1 && got_x - true_x <= 1 &&
              got_y - true_y >= -1 && got_y - true_y <= 1)
            hits++;
        end
      end
    end
    report($sformatf("accuracy_test_b%0d", block), hits, total, block16 ? TARGET_TEST_B16 : TARGET);
  endtask

  // ===========================================================================
  // Phantoms with a truth file
  // ===========================================================================

  // Truth in 1/64 pixel per block size, frame and block
  int truth_x[int][int][int];
  int truth_y[int][int][int];

  function automatic string truth_path(string path);
    return {path.substr(0, path.len() - 5), "_truth.txt"};
  endfunction

  function automatic void read_truth(string path);
    int    fd = $fopen(path, "r");
    string line;
    int    block;
    int    frame;
    int    bx;
    int    by;
    int    vx;
    int    vy;

    truth_x.delete();
    truth_y.delete();
    if (fd == 0) $fatal(1, "%s: cannot open", path);
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%d %d %d %d %d %d", block, frame, bx, by, vx, vy) != 6)
        $fatal(1, "%s: unparsed line %s", path, line);
      truth_x[block][frame][(by<<16)|bx] = vx;
      truth_y[block][frame][(by<<16)|bx] = vy;
    end
    $fclose(fd);
  endfunction

  function automatic void read_phantom(string path, output int width, output int height,
                                       output pix_array_t images[$]);
    int    fd = $fopen(path, "r");
    string line;
    int    frames;
    int    depth;
    int    value;

    if (fd == 0) $fatal(1, "%s: cannot open", path);
    void'($fgets(line, fd));
    void'($fgets(line, fd));
    if ($sscanf(line, "// width %d height %d frames %d depth %d", width, height, frames, depth) != 4
        || depth != 8)
      $fatal(1, "%s: header %s", path, line);
    for (int n = 0; n < frames; n++) begin
      pix_array_t pix = new[width * height];
      for (int i = 0; i < width * height; i++) begin
        if ($fscanf(fd, "%h", value) != 1) $fatal(1, "%s: short file", path);
        pix[i] = shortint'(value);
      end
      images.push_back(pix);
    end
    $fclose(fd);
  endfunction

  // A block counts when it is textured and its whole match at its own true
  // vector lies inside the frame. A miss is charged to the coarse search when
  // the coarse vector lies more than one decimated pixel from the truth.
  task automatic run_truth_phantom(string name, bit block16, pix_array_t images[$], int width,
                                   int height, int unsigned least);
    int              block = block16 ? 16 : 8;
    vtnr_model       model = new_model(width, height, block16);
    vtnr_model_frame f;
    int unsigned     hits = 0;
    int unsigned     total = 0;
    int unsigned     coarse_misses = 0;
    real             true_x;
    real             true_y;
    real             error_x;
    real             error_y;
    real             coarse_x;
    real             coarse_y;
    int              b;

    foreach (images[n]) begin
      push_frame(model, images[n], width, height, f);
      if (n == 0) continue;
      for (int by = 0; by < height / block; by++) begin
        for (int bx = 0; bx < width / block; bx++) begin
          b = by * (width / block) + bx;
          if (!truth_x[block][n].exists((by << 16) | bx)) $fatal(1, "no truth for a block");
          true_x = real'(truth_x[block][n][(by<<16)|bx]) / 64.0;
          true_y = real'(truth_y[block][n][(by<<16)|bx]) / 64.0;
          if (block_deviation(f, bx, by, block) < 8 * block * block) continue;
          if ($floor(bx * block + true_x) < 0.0 || $floor(by * block + true_y) < 0.0 ||
              $ceil(bx * block + block - 1 + true_x) > real'(width - 1) ||
              $ceil(by * block + block - 1 + true_y) > real'(height - 1))
            continue;
          error_x = real'($signed(f.field_vx[b][0])) / 4.0 - true_x;
          error_y = real'($signed(f.field_vy[b][0])) / 4.0 - true_y;
          total++;
          if (f.field_valid[b][0] && error_x * error_x <= 0.0625 + 1.0e-9 &&
              error_y * error_y <= 0.0625 + 1.0e-9) begin
            hits++;
            continue;
          end
          coarse_x = 4.0 * real'(f.coarse_x[b]) - true_x;
          coarse_y = 4.0 * real'(f.coarse_y[b]) - true_y;
          if (coarse_x * coarse_x > 16.0 || coarse_y * coarse_y > 16.0) coarse_misses++;
          if ($test$plusargs("debug"))
            $display("miss B %0d frame %0d (%0d, %0d): true (%.2f, %.2f) coarse (%0d, %0d) v1 (%0d, %0d)",
                     block, n, bx, by, true_x, true_y, f.coarse_x[b], f.coarse_y[b],
                     $signed(f.field_vx[b][0]), $signed(f.field_vy[b][0]));
        end
      end
    end
    report($sformatf("%s_b%0d", name, block), hits, total, TARGET, least);
    $display("RESULT %s_b%0d_coarse penalty %0d columns %0d: %0d of %0d misses with the coarse vector more than one decimated pixel from the truth",
             name, block, penalty, columns, coarse_misses, total - hits);
  endtask

  // Three frames of the fine texture give about 70 counted blocks at 16x16.
  task automatic run_file(string name, string path, int unsigned least);
    pix_array_t images[$];
    int         width;
    int         height;

    read_truth(truth_path(path));
    read_phantom(path, width, height, images);
    run_truth_phantom(name, 1'b1, images, width, height, least);
    run_truth_phantom(name, 1'b0, images, width, height, least);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    string path;
    string name = "accuracy_draw";

    void'($value$plusargs("penalty=%d", penalty));
    void'($value$plusargs("columns=%d", columns));
    if (penalty > 255 || !(columns inside {4, 8})) $fatal(1, "penalty or columns out of range");

    // one further phantom alone, for the draws of a texture
    if ($value$plusargs("phantom=%s", path)) begin
      void'($value$plusargs("name=%s", name));
      run_file(name, path, 50);
    end else begin
      run_test_phantom(1'b1);
      run_test_phantom(1'b0);
      run_file("accuracy_zoom", ZOOM_PATH, 200);
      run_file("accuracy_fine", FINE_PATH, 50);
    end

    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
