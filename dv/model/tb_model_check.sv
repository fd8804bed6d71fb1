// =============================================================================
// tb_model_check.sv : runs the model on a phantom and dumps its results
// =============================================================================

module tb_model_check;
  import vtnr_model_pkg::*;

  // ===========================================================================
  // Phantom
  // ===========================================================================

  int unsigned width;
  int unsigned height;
  int unsigned frames;
  int unsigned depth;
  int unsigned angles = 1;
  int unsigned samples    [];

  string       case_path;
  string       out_dir;
  int          seed = 1;
  int          errors = 0;

  function automatic int unsigned depth_code_of(int unsigned bits);
    case (bits)
      8:       return 0;
      10:      return 1;
      12:      return 2;
      default: return 3;
    endcase
  endfunction

  task automatic read_case();
    int    fd;
    int    value;
    int    count;
    string line;

    fd = $fopen(case_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_path);
    void'($fgets(line, fd));
    void'($fgets(line, fd));
    if ($sscanf(
            line, "// width %d height %d frames %d depth %d", width, height, frames, depth
        ) != 4)
      $fatal(1, "bad header in %s: %s", case_path, line);
    if ($sscanf(line, "// width %d height %d frames %d depth %d angles %d", width, height, frames,
                depth, angles) != 5)
      angles = 1;
    samples = new[width * height * frames];
    count   = 0;
    while (count < int'(samples.size()) && $fscanf(
        fd, "%h", value
    ) == 1) begin
      samples[count] = value;
      count++;
    end
    $fclose(fd);
    if (count != int'(samples.size()))
      $fatal(1, "%s holds %0d of %0d samples", case_path, count, samples.size());
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic vtnr_model_cfg make_cfg(bit block16, int unsigned hist_depth,
                                             int unsigned weight);
    vtnr_model_cfg cfg = new();
    cfg.width      = width;
    cfg.height     = height;
    cfg.depth_code = depth_code_of(depth);
    cfg.block16    = block16;
    cfg.hist_depth = hist_depth;
    cfg.weight     = weight;
    foreach (cfg.slot_base[s]) cfg.slot_base[s] = 64'h10_0000_0000 + 64'h10_0000 * s;
    return cfg;
  endfunction

  function automatic vtnr_model_frame image_of(int unsigned frame);
    vtnr_model_frame image = new();
    image.cfg        = make_cfg(1'b1, 5, 256);
    image.stored_pix = new[width * height];
    foreach (image.stored_pix[i]) image.stored_pix[i] = 16'(samples[frame*width*height+i]);
    return image;
  endfunction

  function automatic int open_dump(string file_name);
    int fd = $fopen({out_dir, "/", file_name}, "w");
    if (fd == 0) $fatal(1, "cannot write %s/%s", out_dir, file_name);
    return fd;
  endfunction

  task automatic dump_array(int fd, string name, shortint unsigned values[]);
    $fwrite(fd, "%s", name);
    foreach (values[i]) $fwrite(fd, " %0d", values[i]);
    $fwrite(fd, "\n");
  endtask

  task automatic dump_frame(int fd, vtnr_model_frame f);
    $fwrite(fd, "frame %0d slot %0d refs %0d flushed %0d malformed %0d extra %0d events %0d",
            f.frame_num, f.slot, f.num_refs, f.flushed_before, f.malformed, f.extra_lines,
            f.events);
    $fwrite(fd, " steer %0d angle_err %0d\n", f.steer, f.angle_err);
    dump_array(fd, "stored", f.stored_pix);
    dump_array(fd, "out", f.out_pix);
    dump_array(fd, "blend", f.blend_pix);
    dump_array(fd, "dec", f.dec);
    $fwrite(fd, "valid");
    foreach (f.field_valid[b]) $fwrite(fd, " %0d", f.field_valid[b]);
    $fwrite(fd, "\nkeep");
    foreach (f.keep[b]) $fwrite(fd, " %0d", f.keep[b]);
    $fwrite(fd, "\nvectors");
    foreach (f.field_vx[b])
      for (int k = 0; k < 4; k++) $fwrite(fd, " %0d %0d", f.field_vx[b][k], f.field_vy[b][k]);
    $fwrite(fd, "\n");
  endtask

  // ===========================================================================
  // Full frames through the public interface
  // ===========================================================================

  task automatic run_clean(string name, vtnr_model_cfg cfg, bit estimators = 1'b0,
                           int read_errors = 0);
    vtnr_model         model = new();
    vtnr_model_frame   f;
    bit                more;
    int                fd;
    int                popped = 0;
    longint unsigned   error_at;
    longint unsigned   region_at;
    int unsigned       region_bytes;
    vtnr_model::geom_t geom = vtnr_model::geom_of(cfg);

    model.estimators_present = estimators;
    model.stats_present      = estimators;

    fd                       = open_dump({name, ".txt"});
    $fwrite(fd, "run width %0d height %0d depth %0d block16 %0d hist %0d weight %0d range %0d ",
            width, height, depth, cfg.block16, cfg.hist_depth, cfg.weight, cfg.search_range);
    $fwrite(fd, "penalty %0d excl %0d cut %0d estimators %0d base %0d step %0d ", cfg.penalty,
            cfg.excl_mult, cfg.cut_fraction, estimators, cfg.slot_base[0],
            cfg.slot_base[1] - cfg.slot_base[0]);
    $fwrite(fd, "spatial %0d strength %0d threshold %0d gain %0d\n", cfg.sp_enable,
            cfg.sp_strength, cfg.sp_threshold, cfg.sp_gain);
    $fwrite(fd, "angles %0d\n", cfg.angles);

    // one failed byte each in the frame, decimated or field region of a slot,
    // listed for the replay
    for (int e = 0; e < read_errors; e++) begin
      case (e % 3)
        0: begin
          region_at    = 0;
          region_bytes = geom.strips * geom.height_pad * 32;
        end
        1: begin
          region_at    = geom.frame_pages * 4096;
          region_bytes = geom.dec_height * geom.dec_stride * 32;
        end
        default: begin
          region_at    = (geom.frame_pages + geom.dec_pages) * 4096;
          region_bytes = geom.blocks_x * geom.blocks_y * 16;
        end
      endcase
      error_at = cfg.slot_base[e%6] + region_at + $urandom_range(0, region_bytes - 1);
      model.add_read_error(error_at, error_at + 1, 2);
      $fwrite(fd, "error %0d\n", error_at);
    end
    model.write_live(cfg);
    model.write_commit();
    model.write_enable(1'b1);
    for (int n = 0; n < int'(frames); n++)
      for (int y = 0; y < int'(height); y++)
        for (int x = 0; x < int'(width); x++)
          model.push_beat(16'(samples[(n*height+y)*width+x]), x == 0 && y == 0,
                          x == int'(width) - 1, n % cfg.angles);
    model.end_of_input();

    more = model.pop_frame(f);
    while (more) begin
      dump_frame(fd, f);
      if (estimators) begin
        $fwrite(fd, "failed %0d %0d %0d %0d %0d\noptional %0d\n", f.read_failed,
                f.read_fail_block[0], f.read_fail_block[1], f.read_fail_block[2],
                f.read_fail_block[3], f.events_optional);
        $fwrite(fd, "scene %0d\ndev", f.scene_cut);
        foreach (f.block_dev[b]) $fwrite(fd, " %0d", f.block_dev[b]);
        $fwrite(fd, "\nsad");
        foreach (f.sad[b]) for (int k = 0; k < 4; k++) $fwrite(fd, " %0d", f.sad[b][k]);
        $fwrite(fd, "\nstats");
        foreach (f.stats[i]) $fwrite(fd, " %0d", f.stats[i]);
        $fwrite(fd, "\n");
      end
      popped++;
      more = model.pop_frame(f);
    end
    $fclose(fd);

    if (popped != int'(frames)) begin
      $display("%s: model returned %0d of %0d frames", name, popped, frames);
      errors++;
    end
    if (model.last_commit_refused() || model.unexpected_beats != 0) begin
      $display("%s: commit refused or beats unexpected", name);
      errors++;
    end
  endtask

  // Frames with random shape faults, the beats written out for an independent replay.
  task automatic run_shapes(string name, bit block16);
    vtnr_model       model = new();
    vtnr_model_frame f;
    int              fd;
    int              beats_fd;
    int              fault;
    int              line_len;
    int              lines;
    int              cut_line;
    bit              user;
    bit              last;
    int unsigned     data;
    int unsigned     mask = (1 << depth) - 1;

    fd       = open_dump({name, ".txt"});
    beats_fd = open_dump({name, "_beats.txt"});
    $fwrite(fd, "run width %0d height %0d depth %0d block16 %0d hist 5 weight 256\n", width,
            height, depth, block16);
    model.write_live(make_cfg(block16, 5, 256));
    model.write_commit();
    model.write_enable(1'b1);

    for (int n = 0; n < 3 * int'(frames); n++) begin
      // 0 clean, 1 short line, 2 long line, 3 early TUSER, 4 extra lines, 5 TUSER in a full line
      fault    = $urandom_range(0, 9) < 7 ? 0 : $urandom_range(1, 5);
      cut_line = $urandom_range(0, height - 1);
      lines    = fault == 3 ? cut_line + 1 : int'(height) + (fault == 4 ? $urandom_range(1, 3) : 0);
      for (int y = 0; y < lines; y++) begin
        line_len = int'(width);
        if (y == cut_line && fault == 1) line_len = $urandom_range(1, width - 1);
        if (y == cut_line && fault == 2) line_len = int'(width) + $urandom_range(1, 20);
        if (y == cut_line && fault == 3) line_len = $urandom_range(1, width - 1);
        for (int x = 0; x < line_len; x++) begin
          data = $urandom() & 16'hFFFF;
          if (x < int'(width) && y < int'(height))
            data = samples[((n%frames)*height+y)*width+x] | ($urandom() & 16'hF000 & ~mask);
          user = x == 0 && y == 0;
          last = x == line_len - 1 && !(fault == 5 && y == cut_line);
          model.push_beat(16'(data), user, last);
          $fwrite(beats_fd, "%0d %0d %0d\n", data, user, last);
        end

        // a TUSER beat after a complete line is one more pixel past the width
        if (fault == 5 && y == cut_line) begin
          model.push_beat(16'(data), 1'b1, 1'b1);
          $fwrite(beats_fd, "%0d 1 1\n", data);
        end
      end
    end
    model.end_of_input();
    while (model.pop_frame(f)) dump_frame(fd, f);
    $fclose(fd);
    $fclose(beats_fd);
  endtask

  // ===========================================================================
  // Warp and median on their own
  // ===========================================================================

  task automatic run_warp(string name);
    vtnr_model_frame ref_frame = image_of(frames > 1 ? 1 : 0);
    int              fd;
    int              vx;
    int              vy;
    int unsigned     value;
    bit              valid;

    fd = open_dump({name, ".txt"});
    $fwrite(fd, "run width %0d height %0d depth %0d\n", width, height, depth);
    for (int v = 0; v < 24; v++) begin
      if (v < 8) begin
        vx = v % 4;
        vy = v / 4 * 3 - 2;
      end else if (v < 10) begin
        vx = v == 8 ? 4 * int'(width) : -4 * int'(width) - 1;
        vy = 1;
      end else begin
        vx = $urandom_range(0, 128) - 64;
        vy = $urandom_range(0, 128) - 64;
      end
      $fwrite(fd, "warp %0d %0d\nvalue", vx, vy);
      for (int y = 0; y < int'(height); y++) begin
        for (int x = 0; x < int'(width); x++) begin
          valid = vtnr_model::warp_of(ref_frame, x, y, vx, vy, value);
          $fwrite(fd, " %0d", valid ? int'(value) : -1);
        end
      end
      $fwrite(fd, "\n");
    end
    $fclose(fd);
  endtask

  task automatic run_median(string name);
    vtnr_model_frame       images [5];
    int                    fd;
    int unsigned           cand   [4];
    bit              [3:0] valid;
    int unsigned           weight;
    int unsigned           median;
    int unsigned           value;
    int                    vx     [4];
    int                    vy     [4];
    int unsigned           cur;

    for (int i = 0; i < 5; i++) images[i] = image_of(i % frames);
    fd = open_dump({name, ".txt"});
    for (int k = 0; k < 4; k++) begin
      vx[k] = $urandom_range(0, 32) - 16;
      vy[k] = $urandom_range(0, 32) - 16;
    end
    for (int y = 0; y < int'(height); y++) begin
      for (int x = 0; x < int'(width); x++) begin
        cur = images[0].stored_pix[y*width+x];
        for (int k = 0; k < 4; k++) begin
          valid[k] = vtnr_model::warp_of(images[k+1], x, y, vx[k], vy[k], value);
          cand[k]  = value;
          if ($urandom_range(0, 3) == 0) valid[k] = 1'b0;
        end
        weight = $urandom_range(0, 3) == 0 ? 256 : $urandom_range(0, 256);
        median = vtnr_model::median_of(cur, cand, valid);
        $fwrite(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cur, cand[0], cand[1], cand[2],
                cand[3], valid, weight, median, vtnr_model::blend_of(median, cur, weight));
      end
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Spatial filter
  // ===========================================================================

  // Settings with the extremes first, then random ones, each on one frame of
  // the phantom. A line per setting, then the output, direction and edge
  // weight of every pixel.
  task automatic run_spatial(string name);
    vtnr_model_frame   image;
    vtnr_model::spatial_t result;
    int                fd;
    int unsigned       full = (1 << depth) - 1;
    int unsigned       strength  [$] = '{256, 0, 256, 256, 256, 256, 128, 1, 255, 256};
    int unsigned       threshold [$] = '{64, 64, 0, 65535, 0, 0, full / 8, 0, 1, 262143};
    int unsigned       gain      [$] = '{16, 255, 0, 255, 255, 1, 64, 255, 128, 255};

    // a one-pixel line of the 16-bit phantoms stands 35,000 above or below its field
    if (depth == 16) begin
      strength.push_back(256);
      threshold.push_back(2000);
      gain.push_back(16);
    end
    repeat (6) begin
      strength.push_back($urandom_range(0, 3) == 0 ? 256 : $urandom_range(0, 256));
      threshold.push_back($urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, full));
      gain.push_back($urandom_range(0, 3) == 0 ? 255 : $urandom_range(0, 255));
    end

    fd = open_dump({name, ".txt"});
    foreach (strength[s]) begin
      image = image_of(s % frames);
      $fwrite(fd, "setting frame %0d strength %0d threshold %0d gain %0d\n", s % frames,
              strength[s], threshold[s] & 32'hFFFF, gain[s]);
      for (int item = 0; item < 3; item++) begin
        $fwrite(fd, "%s", item == 0 ? "out" : (item == 1 ? "direction" : "weight"));
        for (int y = 0; y < int'(height); y++) begin
          for (int x = 0; x < int'(width); x++) begin
            result = vtnr_model::spatial_pixel(image.stored_pix, width, height, x, y, strength[s],
                                               threshold[s] & 32'hFFFF, gain[s]);
            $fwrite(fd, " %0d", item == 0 ? result.value :
                    (item == 1 ? result.direction : result.weight));
          end
        end
        $fwrite(fd, "\n");
      end
    end
    $fclose(fd);
  endtask

  function automatic vtnr_model_cfg spatial_cfg(bit block16, int unsigned threshold,
                                                int unsigned gain);
    vtnr_model_cfg cfg = make_cfg(block16, 5, 256);
    cfg.sp_enable    = 1'b1;
    cfg.sp_threshold = threshold;
    cfg.sp_gain      = gain;
    return cfg;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    vtnr_model_cfg cfg;
    string         spatial_runs = "";
    int unsigned   threshold;

    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "+case=<phantom.hex> is required");
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "+out=<directory> is required");
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("spatial=%s", spatial_runs));
    process::self().srandom(seed);

    read_case();
    if (!$test$plusargs("spatial_only")) begin
      cfg = make_cfg(1'b1, 5, 256);
      run_clean("clean16", cfg);
      run_clean("clean8", make_cfg(1'b0, 3, 160));
      run_clean("single", make_cfg(1'b1, 1, 256));
      run_clean("motion", cfg, 1'b1);
      cfg              = make_cfg(1'b0, 4, 200);
      cfg.search_range = 6;
      cfg.penalty      = 3;
      cfg.excl_mult    = 24;
      cfg.cut_fraction = 64;
      run_clean("motion8", cfg, 1'b1);
      run_clean("errors8", cfg, 1'b1, 6);
      run_clean("errors16", make_cfg(1'b1, 5, 256), 1'b1, 6);
      run_shapes("shapes", seed[0]);
      run_warp("warp");
      run_median("median");
    end

    // compounding at the phantom's own number of angles
    if (angles > 1) begin
      cfg              = make_cfg(1'b1, 5, 256);
      cfg.angles       = angles;
      cfg.search_range = 8;
      run_clean("steered16", cfg, 1'b1);
      cfg              = make_cfg(1'b0, 2, 256);
      cfg.angles       = angles;
      cfg.search_range = 8;
      run_clean("steered8", cfg, 1'b1);
    end

    // filter settings of the figures, the threshold at 32 for 8 bits
    threshold = 32 << (depth - 8);
    if (spatial_runs != "") run_spatial("spatial");
    if (spatial_runs == "motion") begin
      run_clean("spatial_motion16", spatial_cfg(1'b1, threshold, 64), 1'b1);
      run_clean("spatial_motion8", spatial_cfg(1'b0, threshold, 64), 1'b1);
    end else if (spatial_runs == "edge") begin
      run_clean("spatial_edge", spatial_cfg(1'b1, threshold, 64));
      run_clean("spatial_edge_gain0", spatial_cfg(1'b1, threshold, 0));
      run_clean("spatial_edge_reset", spatial_cfg(1'b1, 32, 64));
    end

    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
