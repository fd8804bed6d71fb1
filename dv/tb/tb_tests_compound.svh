// =============================================================================
// tb_tests_compound.svh : steered-angle compounding at the top level
// =============================================================================

// ===========================================================================
// Sets and checks
// ===========================================================================

int unsigned compound_angles = 3;

function automatic vtnr_tb_cfg compound_set(int unsigned angles, int unsigned area = 0);
  vtnr_tb_cfg set = new();
  set.area = area;
  if (!set.randomize() with {
        size_kind == SIZE_SMALL;
        width <= 128;
        height <= 96;
        hist_depth == 5;
      })
    vtnr_tb_log::error("register set randomization failed");
  set.angles = angles;
  return set;
endfunction

function automatic vtnr_scene compound_scene(vtnr_tb_cfg set);
  vtnr_motion_scene moving = new(set.width, set.height, set.depth_bits());
  moving.speckle_percent = 30;
  moving.set_steps('{4, -2, 3}, '{2, 4, -3});
  return moving;
endfunction

// Steering indices from the next frame on, cycling through K.
function automatic void compound_steer(int unsigned angles, int unsigned first = 0);
  source.frame_steer = first;
  source.steer_cycle = angles;
endfunction

// No frame averages two frames of one angle, and ANGLE_ERR and its interrupt
// follow the frames that the model flagged.
task automatic compound_check();
  logic        [31:0] status;
  logic        [31:0] enables;
  int unsigned        steer_of  [longint unsigned];
  int unsigned        run_of    [$];
  int unsigned        run = 0;
  int unsigned        twice = 0;

  wait_source_idle();
  monitor.end_of_input();
  while (scoreboard.pending()) @(posedge clk);
  wait_quiet();

  // Frames are numbered from 0 again after a reset, so a frame number that
  // does not rise starts a new run and frames are looked up within their run.
  foreach (scoreboard.kept[i]) begin
    if (i > 0 && scoreboard.kept[i].frame_num <= scoreboard.kept[i-1].frame_num) run++;
    run_of.push_back(run);
    steer_of[{32'(run), 32'(scoreboard.kept[i].frame_num)}] = scoreboard.kept[i].steer;
    vtnr_tb_log::debug($sformatf(
                       "run %0d frame %0d index %0d K = %0d references %0d (frames %0d %0d %0d %0d)",
                       run,
                       scoreboard.kept[i].frame_num,
                       scoreboard.kept[i].steer,
                       scoreboard.kept[i].cfg.angles,
                       scoreboard.kept[i].num_refs,
                       scoreboard.kept[i].ref_frame[0],
                       scoreboard.kept[i].ref_frame[1],
                       scoreboard.kept[i].ref_frame[2],
                       scoreboard.kept[i].ref_frame[3]
                       ));
  end

  // references of one angle or too far back
  foreach (scoreboard.kept[i]) begin
    vtnr_model_frame frame = scoreboard.kept[i];
    bit              [7:0] angles_seen = 8'(1) << frame.steer;
    if (frame.cfg.angles < 2) continue;
    for (int k = 0; k < int'(frame.num_refs); k++) begin
      int unsigned     older = frame.ref_frame[k];
      longint unsigned key = {32'(run_of[i]), 32'(older)};
      if (!steer_of.exists(key)) continue;
      if (angles_seen[steer_of[key]] || frame.frame_num - older >= frame.cfg.angles) begin
        if (twice == 0)
          vtnr_tb_log::info($sformatf(
                            "run %0d frame %0d (index %0d, K = %0d) reference %0d is frame %0d %s",
                            run_of[i],
                            frame.frame_num,
                            frame.steer,
                            frame.cfg.angles,
                            k,
                            older,
                            $sformatf("at index %0d and distance %0d", steer_of[key],
                                      frame.frame_num - older)
                            ));
        twice++;
      end
      angles_seen[steer_of[key]] = 1'b1;
    end
  end
  if (twice != 0)
    vtnr_tb_log::error($sformatf("%0d references repeat an angle or lie beyond K - 1", twice));

  apb.read(REG_STATUS, status);
  apb.read(REG_IRQ_ENABLE, enables);
  if (status[7] !== (model.angle_errors != 0))
    vtnr_tb_log::error($sformatf(
                       "STATUS ANGLE_ERR %0b after %0d frames with an angle error",
                       status[7],
                       model.angle_errors
                       ));
  repeat (2) @(posedge clk);
  if (irq !== |(status[7:0] & enables[7:0]))
    vtnr_tb_log::error($sformatf(
                       "interrupt %0b with STATUS 0x%02h and IRQ_ENABLE 0x%02h",
                       irq,
                       status[7:0],
                       enables[7:0]
                       ));
  vtnr_tb_log::info($sformatf(
                    "%0d frames kept, %0d with an angle error", scoreboard.kept.size(),
                    model.angle_errors));
endtask

task automatic compound_begin(int unsigned angles);
  reset_block(10);
  vtnr_tb_cfg::default_angles = angles;
  scoreboard.kept.delete();
  scoreboard.keep = 1'b1;
  compound_steer(angles);
endtask

// ===========================================================================
// Steady state, breaks and changes of K
// ===========================================================================

task automatic test_compound_steady(int unsigned angles);
  compound_begin(angles);
  cfg   = compound_set(angles);
  scene = compound_scene(cfg);
  random_memory();
  commit_set(cfg);
  apb.write(REG_IRQ_ENABLE, 32'hFF);
  send_frames(scene, 3 * angles + 2);
  compound_check();
endtask

// One index skipped in mid-stream, then an index of K or more, each followed
// by a full cycle.
task automatic test_compound_break(bit index_high);
  int unsigned angles = compound_angles;

  compound_begin(angles);
  cfg   = compound_set(angles);
  scene = compound_scene(cfg);
  commit_set(cfg);
  apb.write(REG_IRQ_ENABLE, 32'h1 << 7);
  send_frames(scene, angles + 1);
  if (index_high) begin
    source.steer_cycle = 0;
    source.frame_steer = $urandom_range(angles, 7);
    void'(send_frame(scene));
    compound_steer(angles, $urandom_range(0, angles - 1));
  end else begin
    compound_steer(angles, (source.frame_steer + $urandom_range(1, angles - 1)) % angles);
  end
  send_frames(scene, angles + 2);
  compound_check();
  if (model.angle_errors == 0) vtnr_tb_log::error("no angle error was caused");
endtask

// Each set is committed while the frame before it is still arriving, so the
// change meets the previous frame's tail in flight.
task automatic test_compound_k_change(int unsigned order[$]);
  int unsigned beats;

  compound_begin(order[0]);
  cfg   = compound_set(order[0]);
  scene = compound_scene(cfg);
  u_mem.set_read_latency(200);
  commit_set(cfg);
  foreach (order[i]) begin
    if (i > 0) begin
      vtnr_tb_cfg next = cfg.copy();
      next.angles = order[i];
      wait_queued_below(beats / 2);
      commit_set(next);
      cfg = next;
      compound_steer(order[i], $urandom_range(0, order[i] - 1));
    end
    repeat (order[i] + 1) beats = send_frame(scene);
  end
  compound_check();
endtask

// ===========================================================================
// Memory errors
// ===========================================================================

// A write fails in the slot of frame 2 from a middle block row, and the frames
// of the next cycle must drop it from that row without an angle error.
task automatic test_compound_write_error();
  int unsigned           angles = compound_angles;
  longint unsigned       low;
  longint unsigned       high;
  logic            [1:0] resp = (seed % 2 == 1) ? 2'b10 : 2'b11;

  compound_begin(angles);
  cfg = compound_set(angles);
  cfg.width  = 96;
  cfg.height = 96;
  cfg.block16 = 1'b1;
  cfg.place_slots();
  scene = compound_scene(cfg);
  commit_set(cfg);
  apb.write(REG_IRQ_ENABLE, (32'h1 << EV_WRITE_ERR) | (32'h1 << 7));
  send_frames(scene, 2);
  wait_quiet();
  strip_range(cfg, 2, 0, 48, low, high);
  u_mem.add_error_range(1'b1, low, high, resp);
  model.add_write_error(low, high, int'(resp));
  vtnr_tb_log::info($sformatf("writes to [0x%010h, 0x%010h) answer %0d", low, high, resp));
  send_frames(scene, 2 * angles + 1);
  compound_check();
  status_must_set[EV_WRITE_ERR] = 1'b1;
  if (model.angle_errors != 0) vtnr_tb_log::error("a write error raised an angle error");
endtask

// Reads of one angle's frame fail, and the mean keeps the other angles.
task automatic test_compound_read_error();
  int unsigned           angles = compound_angles;
  longint unsigned       low;
  longint unsigned       high;
  logic            [1:0] resp = (seed % 2 == 1) ? 2'b11 : 2'b10;

  compound_begin(angles);
  cfg = compound_set(angles);
  cfg.width  = 96;
  cfg.height = 96;
  cfg.place_slots();
  scene = compound_scene(cfg);
  commit_set(cfg);
  send_frames(scene, 2);
  wait_quiet();
  strip_range(cfg, 1, 1, 32, low, high);
  u_mem.add_error_range(1'b0, low, high, resp);
  model.add_read_error(low, high, int'(resp));
  send_frames(scene, angles + 1);
  compound_check();
  status_must_set[EV_READ_ERR] = 1'b1;
endtask

// ===========================================================================
// Reset, sizes and ranges
// ===========================================================================

// Reset in the middle of a frame, then a register write in the first cycle
// after the reset ends, then a new run.
task automatic test_compound_reset();
  int unsigned angles = compound_angles;
  int unsigned beats;
  logic [31:0] data;
  logic        slverr;

  compound_begin(angles);
  cfg   = compound_set(angles);
  scene = compound_scene(cfg);
  random_memory();
  commit_set(cfg);
  send_frames(scene, angles);
  beats = send_frame(scene);
  wait_queued_below(beats / 2);
  wait_reads_in_flight();
  @(posedge clk);
  rst_n <= 1'b0;
  source.abort();
  repeat ($urandom_range(1, 20)) @(posedge clk);
  model.reset();
  monitor.reset();
  scoreboard.reset();
  sink.reset();
  perf.reset();
  scoreboard.clear_events();
  reset_unit_waits();
  rst_n <= 1'b1;

  cfg = compound_set(5, 1);
  apb.transfer(1'b1, REG_FORMAT, cfg.format_word(), 4'hF, data, slverr, 1'b0);
  apb.check(REG_FORMAT, cfg.format_word(), 32'hFFFF_FFFF, "FORMAT written in the first cycle");
  scene = compound_scene(cfg);
  compound_steer(5, 2);
  commit_set(cfg);
  send_frames(scene, 7);
  compound_check();
endtask

task automatic test_compound_square64();
  compound_begin(5);
  cfg = new();
  if (!cfg.randomize() with {
        size_kind == SIZE_SQUARE64;
        hist_depth == 5;
        weight == 256;
      })
    vtnr_tb_log::error("register set randomization failed");
  cfg.angles = 5;
  begin
    vtnr_motion_scene moving = new(64, 64, cfg.depth_bits());
    moving.speckle_percent = 20;
    moving.set_steps('{16, -12, 8, -16}, '{-8, 16, -16, 12});
    scene = moving;
  end
  commit_set(cfg);
  send_frames(scene, 12);
  compound_check();
endtask

// HISTORY_DEPTH has no say at K = 5, from 1 to 5 alike.
task automatic test_compound_history();
  compound_begin(5);
  for (int pass = 0; pass < 3; pass++) begin
    cfg            = compound_set(5, pass);
    cfg.hist_depth = $urandom_range(1, 5);
    scene          = compound_scene(cfg);
    wait_source_idle();
    commit_set(cfg);
    send_frames(scene, 7);
  end
  compound_check();
endtask

// ===========================================================================
// Random sets, steering and breaks
// ===========================================================================

task automatic test_compound_random();
  int unsigned sets = 4;
  int unsigned angles;
  int unsigned beats = 0;

  compound_begin(1);
  apb.write(REG_IRQ_ENABLE, 32'hFF);
  for (int pass = 0; pass < int'(sets); pass++) begin
    angles = $urandom_range(1, 5);
    cfg    = small_set(pass);
    cfg.angles = angles;
    scene  = compound_scene(cfg);
    random_memory();
    source.gap_percent = $urandom_range(0, 30);
    sink.ready_percent = $urandom_range(60, 100);
    // never write while a start of frame waits for its slot
    if ($urandom_range(0, 1) == 1) wait_source_idle();
    else wait_queued_below(beats / 2);
    commit_set(cfg);
    compound_steer(angles, $urandom_range(0, angles - 1));
    for (int f = 0; f < int'(angles) + 3; f++) begin
      case ($urandom_range(0, 9))
        0: compound_steer(angles, $urandom_range(0, angles - 1));
        1: begin
          source.steer_cycle = 0;
          source.frame_steer = $urandom_range(angles, 7);
          void'(send_frame(scene));
          compound_steer(angles, $urandom_range(0, angles - 1));
        end
        default: ;
      endcase
      beats = send_frame(scene);
    end
  end
  compound_check();
endtask

// ===========================================================================
// Steered phantom
// ===========================================================================

// The phantom's frames are fired at steering index n mod K with the set of
// the model check, and every output is compared with the model.
task automatic test_compound_phantom(string path, int unsigned angles, bit block16);
  pix_array_t images[$];
  int         width;
  int         height;
  int         frames;
  int         depth;
  int         where;

  compound_begin(angles);
  if (!load_phantom(path, width, height, frames, depth, images)) return;
  cfg = new();
  if (!cfg.randomize() with {
        size_kind == SIZE_SMALL;
        hist_depth == (block16 ? 5 : 2);
        weight == 256;
        excl_mult == 48;
        cut_fraction == 128;
        penalty == 0;
      })
    vtnr_tb_log::error("register set randomization failed");
  cfg.width        = width;
  cfg.height       = height;
  cfg.depth_code   = (depth == 8) ? 0 : (depth == 10) ? 1 : (depth == 12) ? 2 : 3;
  cfg.block16      = block16;
  cfg.search_range = 8;
  cfg.angles       = angles;
  cfg.place_slots();
  commit_set(cfg);
  foreach (images[f]) source.push(vtnr_scene::build(images[f], width, height, SHAPE_NORMAL, where));
  compound_check();
  foreach (scoreboard.kept[i])
    if (scoreboard.kept[i].scene_cut)
      vtnr_tb_log::error($sformatf("frame %0d of %s declared a scene cut",
                                   scoreboard.kept[i].frame_num, path));
endtask

// ===========================================================================
// Scene cut
// ===========================================================================

// Checks one frame of a scene-cut phantom, whose only possible cut is frame 3.
// Frame t+1 of a cut excludes references 2 to 4, and frame t+2 references
// frames t+1 and t only.
task automatic compound_cut_frame(vtnr_model_frame frame, int unsigned number, bit cut,
                                  bit frame_by_frame);
  int unsigned angles = frame.cfg.angles;
  int unsigned refs = (number < angles - 1) ? number : angles - 1;
  int unsigned kept_far = 0;
  logic [31:0] data;

  if (frame.frame_num != number) begin
    vtnr_tb_log::error($sformatf("model frame %0d compared where frame %0d was expected",
                                 frame.frame_num, number));
    return;
  end
  if (frame.scene_cut !== (cut && number == 3))
    vtnr_tb_log::error($sformatf("the model declares a scene cut %0b on frame %0d, expected %0b",
                                 frame.scene_cut, number, cut && number == 3));
  if (cut && number >= 5 && number - 3 < refs) refs = number - 3;
  if (frame.num_refs != refs)
    vtnr_tb_log::error($sformatf("frame %0d has %0d references, expected %0d", number,
                                 frame.num_refs, refs));
  for (int k = 0; k < int'(frame.num_refs); k++)
    if (frame.ref_frame[k] != number - 1 - k)
      vtnr_tb_log::error($sformatf("frame %0d takes frame %0d as reference %0d", number,
                                   frame.ref_frame[k], k + 1));
  foreach (frame.keep[b]) if (frame.keep[b][3:1] != 0) kept_far++;
  if (cut && number == 4 && kept_far != 0)
    vtnr_tb_log::error($sformatf("frame 4 after the cut: %0d of %0d blocks keep index 1 to 3",
                                 kept_far, frame.keep.size()));
  if (!frame_by_frame) return;

  // registers, read while the block is idle after the frame
  apb.read(REG_STATS + 12'(4 * 69), data);
  if (data[0] !== (cut && number == 3) || data[31:16] !== 16'(number))
    vtnr_tb_log::error($sformatf(
                       "STATS word 69 after frame %0d is 0x%08h, expected cut bit %0b",
                       number,
                       data,
                       cut && number == 3
                       ));
  apb.read(REG_STATUS, data);
  if (data[EV_SCENE_CUT] !== (cut && number == 3))
    vtnr_tb_log::error($sformatf("STATUS SCENE_CUT %0b after frame %0d, expected %0b",
                                 data[EV_SCENE_CUT], number, cut && number == 3));
  check_stats(frame);
  apb.write(REG_STATUS, 32'h7F);
  scoreboard.clear_events();
endtask

// Runs a scene-cut phantom at the test's K, frame by frame with the registers
// read after each frame, then after a reset back to back, so that frame 5
// may wait for the decision on frame 3.
task automatic compound_cut_phantom(string path, bit cut);
  pix_array_t images[$];
  int         width;
  int         height;
  int         frames;
  int         depth;
  int         where;
  int unsigned first;

  compound_begin(compound_angles);
  if (!load_phantom(path, width, height, frames, depth, images)) return;
  if (frames < 6 || !(depth inside {8, 10, 12, 16})) begin
    vtnr_tb_log::error($sformatf("%s: %0d frames of depth %0d cannot be judged", path, frames,
                                 depth));
    return;
  end
  cfg = motion_set(width, height, 1'b1);
  cfg.depth_code = (depth == 8) ? 0 : (depth == 10) ? 1 : (depth == 12) ? 2 : 3;
  cfg.angles     = compound_angles;
  cfg.place_slots();
  vtnr_tb_log::info($sformatf("%s: %0dx%0d, %0d frames, depth %0d, K = %0d", path, width,
                              height, frames, depth, compound_angles));

  commit_set(cfg);
  first = scoreboard.frames_compared;
  foreach (images[f]) begin
    source.push(vtnr_scene::build(images[f], width, height, SHAPE_NORMAL, where));
    wait_source_idle();
    while (scoreboard.frames_compared < first + f + 1) @(posedge clk);
    wait_quiet();
    compound_cut_frame(scoreboard.last_compared, f, cut, 1'b1);
  end

  wait_quiet();
  check_dram_remaining();
  compound_begin(compound_angles);
  clear_slots(cfg);
  random_memory();
  commit_set(cfg);
  first = scoreboard.frames_compared;
  foreach (images[f]) source.push(vtnr_scene::build(images[f], width, height, SHAPE_NORMAL, where));
  for (int f = 0; f < images.size(); f++) begin
    while (scoreboard.frames_compared < first + f + 1) @(posedge clk);
    compound_cut_frame(scoreboard.last_compared, f, cut, 1'b0);
  end
endtask

// A new scene that differs mostly in level is no cut with compensated
// matching, and a scene whose content differs is one.
task automatic test_compound_scene_cut();
  compound_cut_phantom("dv/tests/cases/scene_cut.hex", 1'b0);
  compound_cut_phantom("dv/tests/cases/scene_cut_content.hex", 1'b1);
  status_must_set[EV_SCENE_CUT] = 1'b1;
  compound_check();
endtask

// ===========================================================================
// Release 1.1 tests run while compounding
// ===========================================================================

task automatic test_compound_reuse(string name);
  compound_begin(compound_angles);
  case (name)
    "compound_flush":           test_flush();
    "compound_size_change":     test_size_change();
    "compound_malformed_short": test_malformed(SHAPE_SHORT_LINE);
    "compound_malformed_tuser": test_malformed(SHAPE_EARLY_TUSER);
    "compound_malformed_extra": test_malformed(SHAPE_EXTRA_LINES);
    "compound_stall70":         test_stall70();
    "compound_sink_hold":       test_sink_hold();
    "compound_throughput": begin
      test_throughput();
      perf_label = $sformatf("%s K=%0d", perf_label, compound_angles);
    end
    default: vtnr_tb_log::error($sformatf("no release 1.1 test for %s", name));
  endcase
  compound_check();
endtask

// ===========================================================================
// Dispatch
// ===========================================================================

task automatic run_compound_test(string name, output bit known);
  known = 1'b1;
  void'($value$plusargs("angles=%d", compound_angles));
  if ($test$plusargs("coarse_level_off")) model.coarse_level_present = 1'b0;
  case (name)
    "compound_steady":       test_compound_steady(compound_angles);
    "compound_break":        test_compound_break(1'b0);
    "compound_index_high":   test_compound_break(1'b1);
    "compound_k_change":     test_compound_k_change('{3, 1, 5, 2, 1, 4});
    "compound_k_change_k3":  test_compound_k_change('{2, 3, 5, 3, 1, 3});
    "compound_write_error":  test_compound_write_error();
    "compound_read_error":   test_compound_read_error();
    "compound_reset":        test_compound_reset();
    "compound_square64":     test_compound_square64();
    "compound_history":      test_compound_history();
    "compound_random":       test_compound_random();
    "compound_scene_cut":    test_compound_scene_cut();
    "compound_spatial": begin
      vtnr_tb_cfg::spatial_mode = SPATIAL_ON;
      test_compound_steady(compound_angles);
    end
    "compound_phantom3":     test_compound_phantom("dv/tests/cases/steered3.hex", 3, 1'b1);
    "compound_phantom5":     test_compound_phantom("dv/tests/cases/steered5.hex", 5, 1'b1);
    "compound_phantom3_sub": test_compound_phantom("dv/tests/cases/steered3_sub.hex", 3, 1'b0);
    "compound_phantom5_sub": test_compound_phantom("dv/tests/cases/steered5_sub.hex", 5, 1'b0);
    default: begin
      if (name.substr(0, 8) == "compound_") test_compound_reuse(name);
      else known = 1'b0;
    end
  endcase
endtask
