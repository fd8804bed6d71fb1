// =============================================================================
// tb_tests_input.svh : tests of the video input's start and flow rules
// =============================================================================

// ===========================================================================
// Pixels in flight
// ===========================================================================

// Counts accepted and sent pixels at every edge and keeps the worst
// difference, for frames that are all well formed.
longint unsigned inflight_in     = 0;
longint unsigned inflight_out    = 0;
longint unsigned inflight_worst  = 0;
longint unsigned inflight_bound  = 0;
int unsigned     inflight_breaks = 0;
bit              inflight_watch  = 1'b0;

task automatic watch_inflight();
  forever begin
    @(posedge clk);
    if (rst_n !== 1'b1 || !inflight_watch) continue;
    if (s_if.tvalid === 1'b1 && s_if.tready === 1'b1) inflight_in++;
    if (m_if.tvalid === 1'b1 && m_if.tready === 1'b1) inflight_out++;
    if (inflight_in > inflight_out && inflight_in - inflight_out > inflight_worst)
      inflight_worst = inflight_in - inflight_out;
    if (inflight_in > inflight_out + inflight_bound) begin
      if (inflight_breaks == 0)
        vtnr_tb_log::error($sformatf(
                           "%0d pixels accepted and not sent, at most %0d allowed",
                           inflight_in - inflight_out,
                           inflight_bound
                           ));
      inflight_breaks++;
    end
  end
endtask

// Waits until TREADY has been low for `cycles` cycles in a row while the
// source presents a beat, or gives up after `limit` cycles.
task automatic wait_input_stalled(int unsigned cycles, int unsigned limit, output bit stalled);
  int unsigned low = 0;
  stalled = 1'b0;
  for (int unsigned waited = 0; waited < limit; waited++) begin
    @(posedge clk);
    if (s_if.tvalid === 1'b1 && s_if.tready !== 1'b1) low++;
    else low = 0;
    if (low >= cycles) begin
      stalled = 1'b1;
      return;
    end
  end
endtask

// The sink is held until the input stops, so the pixels not yet sent reach
// the in-flight limit, which must bind before the ring of three block rows.
// At 8x8 the ring holds exactly the limit at a width of 512, so 1024 is used.
task automatic test_inflight_limit(bit block16);
  int unsigned     width = block16 ? 512 : 1024;
  int unsigned     height = 96;
  longint unsigned limit;
  bit              stalled;

  reset_block(10);
  cfg = new();
  if (!cfg.randomize() with {
        size_kind == SIZE_SMALL;
        depth_code == 3;
      })
    vtnr_tb_log::error("register set randomization failed");
  cfg.width   = width;
  cfg.height  = height;
  cfg.block16 = block16;
  cfg.place_slots();
  scene = new_scene(cfg, SCENE_RANDOM);

  limit = 2 * longint'(cfg.block()) * width + 4096;
  inflight_bound = limit + 2;
  inflight_watch = 1'b1;
  fork
    watch_inflight();
  join_none

  sink.hold = 1'b1;
  commit_set(cfg);
  send_frames(scene, 2);
  wait_input_stalled(2000, 200000, stalled);
  if (!stalled) vtnr_tb_log::error("the input never stalled with the sink held");
  vtnr_tb_log::info($sformatf(
                    "input stalled with %0d pixels accepted and not sent, limit %0d",
                    inflight_in - inflight_out,
                    limit
                    ));
  if (inflight_worst < limit)
    vtnr_tb_log::error($sformatf(
                       "the in-flight limit was not reached, %0d pixels at most, limit %0d",
                       inflight_worst,
                       limit
                       ));

  // a second stall in the middle of the second frame
  sink.hold = 1'b0;
  wait_queued_below(width * height / 2);
  sink.hold = 1'b1;
  wait_input_stalled(2000, 200000, stalled);
  if (!stalled) vtnr_tb_log::error("the input never stalled in the second frame");
  sink.hold = 1'b0;
  send_frames(scene, 1);
  wait_source_idle();
  $display("RESULT inflight_limit B=%0d W=%0d %0d pixels worst, limit %0d plus 2 %s",
           cfg.block(), width, inflight_worst, limit,
           vtnr_tb_log::verdict(1'b1, inflight_breaks == 0 && inflight_worst >= limit));
endtask

// ===========================================================================
// ENABLE cleared in mid-frame with an early TUSER
// ===========================================================================

// Frame 1 is cut short by the TUSER beat of frame 2, which arrives while
// ENABLE is low. The beat is accepted and held, frame 1 is filled and sent,
// and frame 2 must not start until ENABLE is set again.
task automatic test_enable_early_tuser();
  pix_array_t  pix;
  beat_queue_t early;
  beat_queue_t first;
  beat_queue_t rest;
  int          where;
  int unsigned head;
  int unsigned frame_pixels;
  longint      accepted;
  logic [31:0] state;

  reset_block(10);
  cfg   = small_set();
  scene = new_scene(cfg, SCENE_SMOOTH);
  random_memory();
  status_must_set[EV_LENGTH_ERR] = 1'b1;
  frame_pixels = cfg.width * cfg.height;
  commit_set(cfg);
  send_frames(scene, 1);

  // the first part of the short frame goes in with ENABLE high
  pix   = scene.next_frame();
  early = vtnr_scene::build(pix, scene.width, scene.height, SHAPE_EARLY_TUSER, where);
  head  = 1 + $urandom_range(0, early.size() / 2);
  foreach (early[i]) begin
    if (i < int'(head)) first.push_back(early[i]);
    else rest.push_back(early[i]);
  end
  source.push(first);
  wait_source_idle();
  apb.write(REG_CTRL, 32'h0);
  vtnr_tb_log::info($sformatf("ENABLE cleared after %0d of %0d beats of a frame of %0d lines",
                              head, early.size(), where));

  // the rest of it, then the next frame, whose TUSER cuts it short
  accepted = longint'(monitor.beats_accepted) + longint'(rest.size()) + 1;
  source.push(rest);
  void'(send_frame(scene));

  // the cut frame is filled and sent, the next one does not start
  for (int unsigned waited = 0; waited < 200000; waited++) begin
    if (sink.pixels_out >= 2 * frame_pixels) break;
    @(posedge clk);
  end
  repeat (3000) @(posedge clk);
  if (sink.pixels_out != 2 * frame_pixels)
    vtnr_tb_log::error($sformatf("%0d pixels sent while ENABLE was low, %0d expected",
                                 sink.pixels_out, 2 * frame_pixels));
  if (monitor.beats_accepted != accepted)
    vtnr_tb_log::error($sformatf("%0d beats accepted while ENABLE was low, %0d expected",
                                 monitor.beats_accepted, accepted));
  if (sink.frames_started != 2)
    vtnr_tb_log::error($sformatf("%0d frames started at the output while ENABLE was low, 2 expected",
                                 sink.frames_started));
  apb.read(REG_STATE, state);
  if (state[31:16] != 16'd2)
    vtnr_tb_log::error($sformatf("FRAME_COUNT %0d while the TUSER beat was held, 2 expected",
                                 state[31:16]));

  apb.write(REG_CTRL, CTRL_ENABLE);
  send_frames(scene, 1);
endtask

// ===========================================================================
// TUSER among the dropped pixels of a long line
// ===========================================================================

// Line `line` of the frame gets `extra` beats past the width, the first with
// TUSER and the last with TLAST. Every one of them must be dropped.
function automatic beat_queue_t tail_tuser_frame(vtnr_scene from, int line, int extra);
  pix_array_t  pix = from.next_frame();
  int          where;
  beat_queue_t normal = vtnr_scene::build(pix, from.width, from.height, SHAPE_NORMAL, where);
  beat_queue_t beats;
  int          line_end = (line + 1) * from.width - 1;

  for (int i = 0; i < normal.size(); i++) begin
    beat_t beat = normal[i];
    if (i == line_end) beat.last = 1'b0;
    beats.push_back(beat);
    if (i == line_end) begin
      for (int e = 0; e < extra; e++) begin
        beat_t added;
        added.data = 16'($urandom());
        added.user = (e == 0);
        added.last = (e == extra - 1);
        beats.push_back(added);
      end
    end
  end
  return beats;
endfunction

task automatic test_tuser_in_tail();
  reset_block(10);
  cfg   = small_set();
  scene = new_scene(cfg, SCENE_SMOOTH);
  random_memory();
  source.gap_percent = 10;
  status_must_set[EV_LENGTH_ERR] = 1'b1;
  commit_set(cfg);

  send_frames(scene, 1);
  source.push(tail_tuser_frame(scene, $urandom_range(0, cfg.height - 2), $urandom_range(1, 8)));
  send_frames(scene, 2);
  source.push(tail_tuser_frame(scene, cfg.height - 1, $urandom_range(1, 8)));
  send_frames(scene, 2);
endtask

// ===========================================================================
// COMMIT written while an early TUSER beat is held
// ===========================================================================

// Another set for the held frame. Size, block size and slot bases stay, and
// the depth changes, so the masked pixels show which set a frame took.
function automatic vtnr_tb_cfg hold_set(vtnr_tb_cfg from);
  vtnr_tb_cfg other = from.copy();
  other.depth_code = (from.depth_code + $urandom_range(1, 3)) % 4;
  other.weight     = $urandom_range(0, 256);
  other.excl_mult  = $urandom_range(0, 255);
  other.hist_depth = $urandom_range(1, 5);
  return other;
endfunction

// The first `lines` lines of a frame and `extra` pixels of the next one,
// without TLAST on the last of them.
function automatic beat_queue_t cut_frame(vtnr_scene from, int lines, int extra);
  pix_array_t  pix = from.next_frame();
  int          where;
  beat_queue_t normal = vtnr_scene::build(pix, from.width, from.height, SHAPE_NORMAL, where);
  beat_queue_t beats;
  for (int i = 0; i < lines * int'(from.width) + extra; i++) beats.push_back(normal[i]);
  return beats;
endfunction

// Waits for the next accepted beat with TUSER.
task automatic wait_tuser_accepted();
  forever begin
    @(posedge clk);
    if (s_if.tvalid === 1'b1 && s_if.tready === 1'b1 && s_if.tuser === 1'b1) break;
  end
endtask

// Two frames are cut short by the next frame's TUSER beat, which the block
// holds while it fills the cut frame. A new set is committed during each
// hold, first with ENABLE low so that the held beat waits for it, then with
// ENABLE high in the cycles right after the beat is taken, while most of the
// cut frame is still to be filled. Each held frame must take the new set.
task automatic test_commit_during_hold();
  vtnr_tb_cfg  second;
  vtnr_tb_cfg  third;
  beat_queue_t cut;
  beat_queue_t first;
  beat_queue_t rest;
  int unsigned head;
  int unsigned frame_pixels;
  int unsigned lines;

  reset_block(10);
  cfg   = small_set();
  scene = new_scene(cfg, SCENE_SMOOTH);
  random_memory();
  source.gap_percent = 10;
  sink.ready_percent = 90;
  status_must_set[EV_LENGTH_ERR] = 1'b1;
  frame_pixels = cfg.width * cfg.height;
  commit_set(cfg);
  send_frames(scene, 2);

  // held with ENABLE low, which is cleared after the cut frame has begun
  second = hold_set(cfg);
  lines  = $urandom_range(1, cfg.height - 1);
  cut    = cut_frame(scene, lines, $urandom_range(0, cfg.width - 1));
  head   = 1 + $urandom_range(0, cut.size() / 2);
  foreach (cut[i]) begin
    if (i < int'(head)) first.push_back(cut[i]);
    else rest.push_back(cut[i]);
  end
  source.push(first);
  wait_source_idle();
  apb.write(REG_CTRL, 32'h0);
  source.push(rest);
  void'(send_frame(scene));
  vtnr_tb_log::info($sformatf("frame 2 cut after %0d beats, ENABLE low", cut.size()));
  for (int unsigned waited = 0; waited < 200000; waited++) begin
    if (sink.pixels_out >= 3 * frame_pixels) break;
    @(posedge clk);
  end
  repeat (500) @(posedge clk);
  if (sink.pixels_out != 3 * frame_pixels)
    vtnr_tb_log::error($sformatf("%0d pixels sent before the held frame, %0d expected",
                                 sink.pixels_out, 3 * frame_pixels));

  program_set(second);
  apb.write(REG_CTRL, CTRL_COMMIT);
  vtnr_tb_log::info($sformatf("commit during the hold %s", second.describe()));
  apb.check(REG_STATE, {16'd3, 16'h0003}, 32'hFFFF_0007, "STATE with the held beat waiting");
  apb.write(REG_CTRL, CTRL_ENABLE);
  wait_queued_below(frame_pixels - 2);
  apb.check(REG_STATE, {16'd4, 16'h0001}, 32'hFFFF_0007, "STATE after the held frame began");
  scene = new_scene(second, SCENE_SMOOTH);
  send_frames(scene, 2);

  // held with ENABLE high, commit written as the beat is taken
  third = hold_set(second);
  wait_source_idle();
  program_set(third);
  lines = $urandom_range(1, cfg.height / 4);
  cut   = cut_frame(scene, lines, $urandom_range(0, cfg.width - 1));
  source.push(cut);
  void'(send_frame(scene));
  vtnr_tb_log::info($sformatf("frame 6 cut after %0d beats, ENABLE high", cut.size()));
  wait_tuser_accepted();
  wait_tuser_accepted();
  apb.write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT);
  vtnr_tb_log::info($sformatf("commit during the hold %s", third.describe()));
  scene = new_scene(third, SCENE_SMOOTH);
  send_frames(scene, 2);
endtask

// ===========================================================================
// Selection
// ===========================================================================

// runs the named test and sets known, or leaves known clear for another name
task automatic run_input_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "input_inflight_b16":       test_inflight_limit(1'b1);
    "input_inflight_b8":        test_inflight_limit(1'b0);
    "input_enable_early_tuser": test_enable_early_tuser();
    "input_tuser_in_tail":      test_tuser_in_tail();
    "commit_during_hold":       test_commit_during_hold();
    default:                    known = 1'b0;
  endcase
endtask
