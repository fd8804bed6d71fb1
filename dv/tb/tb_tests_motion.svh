// =============================================================================
// tb_tests_motion.svh : top-level tests of the motion chain
// =============================================================================

function automatic vtnr_tb_cfg motion_set(int unsigned width, int unsigned height, bit block16,
                                          int unsigned area = 0);
  vtnr_tb_cfg set = new();
  set.area = area;
  if (!set.randomize() with {
        size_kind == SIZE_SMALL;
        depth_code == 1;
        search_range == 16;
        hist_depth == 5;
        excl_mult == 48;
        cut_fraction == 128;
        penalty == vtnr_pkg::PENALTY_RESET;
        weight == 256;
      })
    vtnr_tb_log::error("register set randomization failed");
  set.width   = width;
  set.height  = height;
  set.block16 = block16;
  set.place_slots();
  return set;
endfunction

// ===========================================================================
// Motion accuracy
// ===========================================================================

// Steps spread over the whole range of RANGE 16, in quarter pixels, with
// every fraction and sign on both axes, at 8-bit depth. The texture band is
// that of texture_subpixel.hex. At seeds 71 and 72 the waves come from the
// fixed draws of vtnr_motion_scene, so every simulator and tb_model_phantoms
// build the same frames. Any other seed draws them at run time.
int accuracy_steps_x[$] = '{1, -5, 10, -15, 22, -29, 37, -45, 54, -62};
int accuracy_steps_y[$] = '{-2, 3, -7, 13, -19, 26, -33, 42, -50, 58};

function automatic vtnr_motion_scene accuracy_scene();
  vtnr_motion_scene moving;
  int               draws[$];

  process::self().srandom(seed);
  moving = new(128, 96, 8, 6, 0.03, 0.12);
  vtnr_motion_scene::accuracy_draws(seed, draws);
  if (draws.size() > 0) moving.set_waves(draws, 0.03, 0.12);
  moving.set_steps(accuracy_steps_x, accuracy_steps_y);
  return moving;
endfunction

task automatic test_motion_accuracy();
  int unsigned      block16 = 1;
  vtnr_motion_scene moving;
  vtnr_model        plain;
  vtnr_model_frame  frame;
  int unsigned      hits = 0;
  int unsigned      blocks = 0;

  void'($value$plusargs("block16=%d", block16));
  reset_block(10);
  cfg = motion_set(128, 96, block16[0]);
  cfg.depth_code = 0;
  cfg.place_slots();
  moving = accuracy_scene();
  random_memory();
  commit_set(cfg);

  for (int f = 0; f <= accuracy_steps_x.size(); f++) begin
    void'(send_frame(moving));
    if (f == 0) continue;
    truth_x[f] = moving.truth_x[f];
    truth_y[f] = moving.truth_y[f];
  end

  // the same phantom at PENALTY 0, model only
  plain  = penalty0_model(128, 96, block16[0]);
  moving = accuracy_scene();
  for (int f = 0; f <= accuracy_steps_x.size(); f++) begin
    plain_frame(plain, moving.next_frame(), 128, 96, frame);
    if (f == 0) continue;
    for (int b = 0; b < frame.field_vx.size(); b++) begin
      int block = block16[0] ? 16 : 8;
      int bx = b % (128 / block);
      int by = b / (128 / block);
      int true_x = moving.truth_x[f];
      int true_y = moving.truth_y[f];
      if (block_deviation(frame, bx, by, block) < 8 * block * block) continue;
      if (bx * block + (true_x >>> 2) < 0 || by * block + (true_y >>> 2) < 0 ||
          (bx + 1) * block + (true_x >>> 2) >= 128 || (by + 1) * block + (true_y >>> 2) >= 96)
        continue;
      blocks++;
      if (frame.field_valid[b][0] &&
          near_vector($signed(frame.field_vx[b][0]), $signed(frame.field_vy[b][0]), true_x, true_y))
        hits++;
    end
  end
  $display("RESULT motion_accuracy_penalty0 block %0d %.1f%% of %0d textured blocks within a quarter pixel, model at PENALTY 0 REPORTED",
           block16[0] ? 16 : 8, 100.0 * hits / (blocks > 0 ? blocks : 1), blocks);
endtask

// ===========================================================================
// Motion accuracy on the rotation and zoom phantom
// ===========================================================================

// A register set of the accuracy tests for a model run of its own
function automatic vtnr_model penalty0_model(int unsigned width, int unsigned height, bit block16);
  vtnr_model_cfg set = new();
  vtnr_model     side = new();

  set.width        = width;
  set.height       = height;
  set.depth_code   = 0;
  set.block16      = block16;
  set.search_range = 16;
  set.hist_depth   = 5;
  set.penalty      = 0;
  foreach (set.slot_base[s]) set.slot_base[s] = 64'h1_0000_0000 + 64'h40_0000 * s;
  side.estimators_present = 1'b1;
  side.coarse_columns     = model.coarse_columns;
  side.write_live(set);
  side.write_commit();
  side.write_enable(1'b1);
  return side;
endfunction

function automatic void plain_frame(vtnr_model side, pix_array_t pix, int width, int height,
                                    output vtnr_model_frame frame);
  for (int y = 0; y < height; y++)
  for (int x = 0; x < width; x++)
  side.push_beat(pix[y*width+x], x == 0 && y == 0, x == width - 1);
  if (!side.pop_frame(frame)) vtnr_tb_log::error("no frame from the PENALTY 0 model");
endfunction

// mean absolute deviation of the edge-replicated block, times B x B
function automatic longint block_deviation(vtnr_model_frame frame, int bx, int by, int block);
  int     width = int'(frame.cfg.width);
  int     height = int'(frame.cfg.height);
  longint sum = 0;
  longint dev = 0;
  int     mean;
  int     value;

  for (int j = 0; j < block; j++)
  for (int i = 0; i < block; i++)
  sum += frame.stored_pix[clamp_int(by * block + j, 0, height - 1) * width +
                          clamp_int(bx * block + i, 0, width - 1)];
  mean = int'((sum + block * block / 2) / (block * block));
  for (int j = 0; j < block; j++)
  for (int i = 0; i < block; i++) begin
    value = frame.stored_pix[clamp_int(by * block + j, 0, height - 1) * width +
                             clamp_int(bx * block + i, 0, width - 1)];
    dev += value > mean ? value - mean : mean - value;
  end
  return dev;
endfunction

// Hits of one frame's vectors to reference index 0 against the true vector
// of each block at its centre, in 1/64 pixel. A block counts when it is
// textured and its whole match at its own true vector lies inside the frame.
function automatic void zoom_hits(vtnr_model_frame frame, int block, int truth[int],
                                  int truth_y[int], inout int unsigned hits,
                                  inout int unsigned blocks);
  int width = int'(frame.cfg.width);
  int height = int'(frame.cfg.height);

  for (int by = 0; by < height / block; by++) begin
    for (int bx = 0; bx < width / block; bx++) begin
      int  b = by * (width / block) + bx;
      real true_x = real'(truth[(by<<16)|bx]) / 64.0;
      real true_y = real'(truth_y[(by<<16)|bx]) / 64.0;
      real error_x = real'($signed(frame.field_vx[b][0])) / 4.0 - true_x;
      real error_y = real'($signed(frame.field_vy[b][0])) / 4.0 - true_y;

      if (block_deviation(frame, bx, by, block) < 8 * block * block) continue;
      if ($floor(bx * block + true_x) < 0.0 || $floor(by * block + true_y) < 0.0 ||
          $ceil(bx * block + block - 1 + true_x) > real'(width - 1) ||
          $ceil(by * block + block - 1 + true_y) > real'(height - 1))
        continue;
      blocks++;
      if (frame.field_valid[b][0] && error_x * error_x <= 0.0625 + 1.0e-9 &&
          error_y * error_y <= 0.0625 + 1.0e-9)
        hits++;
    end
  end
endfunction

task automatic test_motion_accuracy_zoom();
  accuracy_phantom("zoom_rotation", "motion_accuracy_zoom", 5);
endtask

task automatic test_motion_accuracy_fine();
  accuracy_phantom("fine_texture", "motion_accuracy_fine", 2);
endtask

// Runs a phantom of dv/tests/cases against its truth file. The field region
// of every frame is compared with the model's byte for byte, so the model
// frame's vectors are those the block wrote.
task automatic accuracy_phantom(string name, string key, int unsigned history);
  string           path = {"dv/tests/cases/", name, ".hex"};
  string           truth_path = {"dv/tests/cases/", name, "_truth.txt"};
  int unsigned     block16 = 1;
  int              block;
  pix_array_t      images[$];
  int              width;
  int              height;
  int              frames;
  int              depth;
  int              fd;
  string           line;
  int              entry          [6];
  int              zoom_x         [int][int];
  int              zoom_y         [int][int];
  vtnr_model       plain;
  vtnr_model_frame frame;
  int unsigned     hits = 0;
  int unsigned     blocks = 0;
  int unsigned     plain_hits = 0;
  int unsigned     plain_blocks = 0;
  real             share;

  void'($value$plusargs("block16=%d", block16));
  block = block16[0] ? 16 : 8;
  reset_block(10);
  if (!load_phantom(path, width, height, frames, depth, images)) return;
  fd = $fopen(truth_path, "r");
  if (fd == 0) begin
    vtnr_tb_log::error($sformatf("cannot open %s", truth_path));
    return;
  end
  while ($fgets(line, fd) > 0) begin
    if (line.len() < 2 || line.substr(0, 1) == "//") continue;
    if ($sscanf(line, "%d %d %d %d %d %d", entry[0], entry[1], entry[2], entry[3], entry[4],
                entry[5]) != 6) begin
      vtnr_tb_log::error($sformatf("%s: line not parsed: %s", truth_path, line));
      $fclose(fd);
      return;
    end
    if (entry[0] != block) continue;
    zoom_x[entry[1]][(entry[3]<<16)|entry[2]] = entry[4];
    zoom_y[entry[1]][(entry[3]<<16)|entry[2]] = entry[5];
  end
  $fclose(fd);
  if (depth != 8 || frames < 2 || zoom_x.size() != frames - 1) begin
    vtnr_tb_log::error($sformatf("%s: %0d frames of depth %0d with truth for %0d cannot be judged",
                                 path, frames, depth, zoom_x.size()));
    return;
  end

  cfg = motion_set(width, height, block16[0]);
  cfg.depth_code = 0;
  cfg.hist_depth = history;
  cfg.place_slots();
  random_memory();
  commit_set(cfg);
  plain = penalty0_model(width, height, block16[0]);
  foreach (images[f]) begin
    int where;
    source.push(vtnr_scene::build(images[f], width, height, SHAPE_NORMAL, where));
    wait_source_idle();
    while (scoreboard.frames_compared < f + 1) @(posedge clk);
    plain_frame(plain, images[f], width, height, frame);
    if (f == 0) continue;
    zoom_hits(scoreboard.last_compared, block, zoom_x[f], zoom_y[f], hits, blocks);
    zoom_hits(frame, block, zoom_x[f], zoom_y[f], plain_hits, plain_blocks);
  end

  share = 100.0 * hits / (blocks > 0 ? blocks : 1);
  $display("RESULT %s block %0d %.1f%% of %0d textured blocks within a quarter pixel, limit 95%% %s",
           key, block, share, blocks, vtnr_tb_log::verdict(1'b1, blocks > 0 && share >= 95.0));
  $display("RESULT %s_penalty0 block %0d %.1f%% of %0d textured blocks within a quarter pixel, model at PENALTY 0 REPORTED",
           key, block, 100.0 * plain_hits / (plain_blocks > 0 ? plain_blocks : 1), plain_blocks);
  if (blocks == 0 || share < 95.0)
    vtnr_tb_log::target_missed($sformatf("motion accuracy on %s %.1f%% at block %0d below 95%%", path,
                                 share, block));
endtask

function automatic void report_accuracy();
  real share;
  bit  ok;

  if (accuracy_blocks == 0) begin
    $display("RESULT motion_accuracy block %0d no textured block measured FAIL", cfg.block());
    vtnr_tb_log::target_missed("motion accuracy: no textured block was measured");
    return;
  end
  share = 100.0 * accuracy_hits / accuracy_blocks;
  ok    = share >= 95.0;
  $display(
      "RESULT motion_accuracy block %0d %.1f%% of %0d textured blocks within a quarter pixel, limit 95%% %s",
      cfg.block(), share, accuracy_blocks, vtnr_tb_log::verdict(1'b1, ok));
  $display(
      "RESULT motion_accuracy_edge block %0d %0d of %0d textured blocks matched across the border within a quarter pixel, %0d flat blocks REPORTED",
      cfg.block(), accuracy_edge_hits, accuracy_edge, accuracy_flat);
  vtnr_tb_log::info($sformatf(
                    "the model's own vectors put %0d of the %0d blocks within a quarter pixel",
                    accuracy_model,
                    accuracy_blocks
                    ));
  if (!ok)
    vtnr_tb_log::target_missed($sformatf(
                               "motion accuracy %.1f%% at block %0d below 95%%", share, cfg.block()));
endfunction

// ===========================================================================
// Vectors off every border
// ===========================================================================

// Content moves right, left, down and up for four frames each, so that the
// edge blocks of every side match against samples outside the frame. The
// first pass has partial blocks at 16x16, the second at 8x8.
task automatic test_motion_borders();
  int steps_x[$] = '{11, 11, 11, 11, -11, -11, -11, -11, 1, 1, 1, 1, -1, -1, -1, -1};
  int steps_y[$] = '{1, 1, 1, 1, -1, -1, -1, -1, 11, 11, 11, 11, -11, -11, -11, -11};

  reset_block(10);
  random_memory();
  source.gap_percent = 10;
  for (int pass = 0; pass < 2; pass++) begin
    vtnr_tb_cfg       set = motion_set(100, pass == 0 ? 72 : 70, pass == 0, pass);
    vtnr_motion_scene moving = new(set.width, set.height, set.depth_bits());
    int unsigned      beats;

    moving.set_steps(steps_x, steps_y);
    moving.speckle_percent = 10;
    commit_set(set);
    cfg = set;
    for (int f = 0; f <= steps_x.size(); f++) beats = send_frame(moving);
    wait_queued_below(beats / 2);
  end
endtask

// ===========================================================================
// Every search range
// ===========================================================================

// Flat speckle, new in every frame, leaves the best vectors scattered over
// the whole search range. Two frames per range at each block size.
task automatic test_motion_range();
  reset_block(10);
  random_memory();
  for (int pass = 0; pass < 2; pass++) begin
    vtnr_tb_cfg       set = motion_set(64, 64, pass == 0, pass);
    vtnr_motion_scene flat = new(set.width, set.height, set.depth_bits(), 0);
    int unsigned      beats;

    flat.speckle_percent = 100;
    for (int range = 4; range <= 16; range++) begin
      set.search_range = range;
      commit_set(set);
      cfg = set.copy();
      beats = send_frame(flat);
      beats = send_frame(flat);
      wait_queued_below(beats / 2);
    end
  end
endtask

// ===========================================================================
// Scene cut
// ===========================================================================

// Frames 0 to 2 of the phantom show one scene and frames 3 to 6 another, so
// frame 3 must be declared a cut, frame 4 must keep no reference beyond
// index 0 and frame 5 must start with frames 4 and 3 alone.
task automatic check_cut_frame(vtnr_model_frame frame, int unsigned number, bit frame_by_frame);
  logic [31:0] data;
  int unsigned blocks = frame.keep.size();
  int unsigned kept_far = 0;

  if (frame.frame_num != number) begin
    vtnr_tb_log::error($sformatf("model frame %0d compared where frame %0d was expected",
                                 frame.frame_num, number));
    return;
  end
  if (frame.scene_cut !== (number == 3))
    vtnr_tb_log::error($sformatf(
                       "the model declares a scene cut %0b on frame %0d, the phantom has its cut on frame 3",
                       frame.scene_cut,
                       number
                       ));
  foreach (frame.keep[b]) if (frame.keep[b][3:1] != 0) kept_far++;
  if (number == 4 && (frame.num_refs != 4 || kept_far != 0))
    vtnr_tb_log::error($sformatf(
                       "frame 4 after the cut: %0d references, %0d of %0d blocks keep index 1 to 3",
                       frame.num_refs,
                       kept_far,
                       blocks
                       ));
  if (number == 5 && (frame.num_refs != 2 || frame.ref_frame[0] != 4 || frame.ref_frame[1] != 3))
    vtnr_tb_log::error($sformatf(
                       "frame 5 after the cut: %0d references, first %0d and %0d, expected frames 4 and 3",
                       frame.num_refs,
                       frame.ref_frame[0],
                       frame.ref_frame[1]
                       ));
  if (!frame_by_frame) return;

  // block registers, read while the block is idle after the frame
  apb.read(REG_STATS + 12'(4 * 69), data);
  if (data[0] !== (number == 3) || data[31:16] !== 16'(number))
    vtnr_tb_log::error($sformatf(
                       "STATS word 69 after frame %0d is 0x%08h, expected frame %0d with cut bit %0b",
                       number,
                       data,
                       number,
                       number == 3
                       ));
  apb.read(REG_STATUS, data);
  if (data[EV_SCENE_CUT] !== (number == 3))
    vtnr_tb_log::error($sformatf(
                       "STATUS SCENE_CUT %0b after frame %0d, expected %0b",
                       data[EV_SCENE_CUT],
                       number,
                       number == 3
                       ));
  check_stats(frame);
  apb.write(REG_STATUS, 32'h7F);
  scoreboard.clear_events();
endtask

task automatic test_scene_cut();
  string      path = "dv/tests/cases/scene_cut.hex";
  pix_array_t images[$];
  int         width;
  int         height;
  int         frames;
  int         depth;

  reset_block(10);
  if (!load_phantom(path, width, height, frames, depth, images)) return;
  if (frames < 6 || !(depth inside {8, 10, 12, 16})) begin
    vtnr_tb_log::error($sformatf("%s: %0d frames of depth %0d cannot be judged", path, frames, depth
                       ));
    return;
  end
  cfg = motion_set(width, height, 1'b1);
  cfg.depth_code = (depth == 8) ? 0 : (depth == 10) ? 1 : (depth == 12) ? 2 : 3;
  cfg.place_slots();
  vtnr_tb_log::info($sformatf(
                    "%s: %0dx%0d, %0d frames, depth %0d", path, width, height, frames, depth));

  // frame by frame, with the registers read after each frame
  commit_set(cfg);
  foreach (images[f]) begin
    int where;
    source.push(vtnr_scene::build(images[f], width, height, SHAPE_NORMAL, where));
    wait_source_idle();
    while (scoreboard.frames_compared < f + 1) @(posedge clk);
    wait_quiet();
    check_cut_frame(scoreboard.last_compared, f, 1'b1);
  end

  // back to back, so that frame 5 may have to wait for the decision on frame 3
  wait_quiet();
  check_dram_remaining();
  reset_block(10);
  clear_slots(cfg);
  random_memory();
  commit_set(cfg);
  foreach (images[f]) begin
    int where;
    source.push(vtnr_scene::build(images[f], width, height, SHAPE_NORMAL, where));
  end
  for (int f = 0; f < images.size(); f++) begin
    while (scoreboard.frames_compared < images.size() + f + 1) @(posedge clk);
    check_cut_frame(scoreboard.last_compared, f, 1'b0);
  end
  status_must_set[EV_SCENE_CUT] = 1'b1;
endtask

// ===========================================================================
// Read error with the estimators running
// ===========================================================================

// Frame 5 reads a failing strip of frame 4 as its reference index 0, in the
// middle of the frame, frame 6 as index 1 and frame 7 as index 2.
task automatic test_motion_read_error();
  int unsigned          block16 = 1;
  int                   steps_x                 [$] = '{5, -6, 3, -2, 7, -4};
  int                   steps_y                 [$] = '{-3, 2, 7, -5, 1, 6};
  vtnr_motion_scene     moving;
  longint unsigned      low;
  longint unsigned      high;
  logic            [1:0] resp = (seed % 2 == 1) ? 2'b11 : 2'b10;
  logic            [31:0] data;

  void'($value$plusargs("block16=%d", block16));
  reset_block(10);
  cfg    = motion_set(96, 96, block16[0]);
  moving = new(cfg.width, cfg.height, cfg.depth_bits());
  moving.set_steps(steps_x, steps_y);
  moving.speckle_percent = 10;
  u_mem.set_read_latency(200);
  u_mem.set_ready_percent(70, 70, 70);
  u_mem.set_reorder(1'b1);
  apb.write(REG_IRQ_ENABLE, 32'h1 << EV_READ_ERR);
  commit_set(cfg);
  send_frames(moving, 5);
  wait_quiet();

  strip_range(cfg, 4, 2, 48, low, high);
  u_mem.add_error_range(1'b0, low, high, resp);
  model.add_read_error(low, high, int'(resp));
  vtnr_tb_log::info($sformatf("reads of [0x%010h, 0x%010h) answer %0d", low, high, resp));

  for (int f = 5; f < 8; f++) begin
    vtnr_model_frame frame;
    int              index = f - 5;

    send_frames(moving, 1);
    wait_source_idle();
    while (scoreboard.frames_compared < f + 1) @(posedge clk);
    wait_quiet();
    frame = scoreboard.last_compared;
    if (frame.frame_num != f) begin
      vtnr_tb_log::error($sformatf("model frame %0d compared where frame %0d was expected",
                                   frame.frame_num, f));
      continue;
    end
    vtnr_tb_log::info($sformatf(
                      "frame %0d: model read failures 0x%01h, index %0d from block %0d, READ_ERR event %0b, optional %0b",
                      f,
                      frame.read_failed,
                      index,
                      frame.read_fail_block[index],
                      frame.events[EV_READ_ERR],
                      frame.events_optional[EV_READ_ERR]
                      ));
    if (f == 5 && !frame.read_failed[0])
      vtnr_tb_log::error("the model does not exclude reference index 0 of frame 5");

    apb.read(REG_STATUS, data);
    if (frame.events[EV_READ_ERR] && data[EV_READ_ERR] !== 1'b1)
      vtnr_tb_log::error($sformatf("READ_ERR not set in STATUS after frame %0d", f));
    if (!frame.events[EV_READ_ERR] && !frame.events_optional[EV_READ_ERR] &&
        data[EV_READ_ERR] === 1'b1)
      vtnr_tb_log::error($sformatf("READ_ERR set in STATUS by frame %0d", f));
    if (frame.events[EV_READ_ERR])
      apb.check(REG_READ_ERR, {9'b0, 3'd4, resp, 2'(index), 16'(f)}, 32'h007F_FFFF,
                $sformatf("record of frame %0d", f));
    check_irq($sformatf("after frame %0d", f));
    if (data[EV_READ_ERR] === 1'b1) status_must_set[EV_READ_ERR] = 1'b1;
  end
  void'(send_frame(moving));
endtask

// ===========================================================================
// Speckle reduction with motion
// ===========================================================================

task automatic test_speckle_motion();
  test_speckle("dv/tests/cases/speckle_motion.hex", "speckle_motion", 1'b1);
endtask

// ===========================================================================
// Dispatch
// ===========================================================================

task automatic run_motion_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "motion_accuracy":   test_motion_accuracy();
    "motion_accuracy_zoom": test_motion_accuracy_zoom();
    "motion_accuracy_fine": test_motion_accuracy_fine();
    "motion_borders":    test_motion_borders();
    "motion_range":      test_motion_range();
    "scene_cut":         test_scene_cut();
    "motion_read_error": test_motion_read_error();
    "speckle_motion":    test_speckle_motion();
    default:             known = 1'b0;
  endcase
endtask
