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
        penalty == 0;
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
// every fraction and sign on both axes. The texture band is that of
// texture_subpixel.hex.
task automatic test_motion_accuracy();
  int unsigned      block16 = 1;
  int               steps_x                                                  [$] = '{
      1, -5, 10, -15, 22, -29, 37, -45, 54, -62
  };
  int               steps_y                                                  [$] = '{
      -2, 3, -7, 13, -19, 26, -33, 42, -50, 58
  };
  vtnr_motion_scene moving;

  void'($value$plusargs("block16=%d", block16));
  reset_block(10);
  cfg    = motion_set(128, 96, block16[0]);
  moving = new(cfg.width, cfg.height, cfg.depth_bits(), 6, 0.03, 0.12);
  moving.set_steps(steps_x, steps_y);
  random_memory();
  commit_set(cfg);

  for (int f = 0; f <= steps_x.size(); f++) begin
    void'(send_frame(moving));
    if (f == 0) continue;
    truth_x[f] = moving.truth_x[f];
    truth_y[f] = moving.truth_y[f];
  end
endtask

function automatic void report_accuracy();
  real share;
  bit  ok;

  if (accuracy_blocks == 0) begin
    $display("RESULT motion_accuracy block %0d no textured block measured FAIL", cfg.block());
    vtnr_tb_log::error("motion accuracy: no textured block was measured");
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
    vtnr_tb_log::error($sformatf(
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
    "motion_borders":    test_motion_borders();
    "motion_range":      test_motion_range();
    "scene_cut":         test_scene_cut();
    "motion_read_error": test_motion_read_error();
    "speckle_motion":    test_speckle_motion();
    default:             known = 1'b0;
  endcase
endtask
