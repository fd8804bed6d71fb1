// =============================================================================
// tb_tests_sof_corner.svh : start of frame before the first commit
// =============================================================================

// ===========================================================================
// Idle ports while a start of frame waits
// ===========================================================================

// While sof_watch is set no beat may be taken, and the output stream and
// every memory channel must stay idle. Each kind of break is reported once
// per window.
bit                    sof_watch         = 1'b0;
string                 sof_phase         = "";
bit              [4:0] sof_broken        = '0;
int unsigned           sof_watched       = 0;
longint unsigned       sof_beats_before  = 0;
longint unsigned       sof_pixels_before = 0;

function automatic void sof_break(int kind, string what);
  if (sof_broken[kind]) return;
  sof_broken[kind] = 1'b1;
  vtnr_tb_log::error($sformatf("%s: %s while the start of frame waits, cycle %0d of the wait",
                               sof_phase, what, sof_watched));
endfunction

always @(posedge clk) begin
  if (rst_n === 1'b1 && sof_watch) begin
    sof_watched++;
    if (s_if.tready !== 1'b0) sof_break(0, "input TREADY high");
    if (m_if.tvalid !== 1'b0) sof_break(1, "output TVALID high");
    if (awvalid !== 1'b0) sof_break(2, "AWVALID high");
    if (wvalid !== 1'b0) sof_break(3, "WVALID high");
    if (arvalid !== 1'b0) sof_break(4, "ARVALID high");
  end
end

// The window opens once the source presents its first beat.
task automatic sof_watch_begin(string phase);
  sof_phase         = phase;
  sof_broken        = '0;
  sof_watched       = 0;
  sof_beats_before  = monitor.beats_accepted;
  sof_pixels_before = sink.pixels_out;
  for (int unsigned waited = 0; waited < 1000 && s_if.tvalid !== 1'b1; waited++) @(posedge clk);
  if (s_if.tvalid !== 1'b1) vtnr_tb_log::error($sformatf("%s: the source presents no beat", phase));
  sof_watch = 1'b1;
endtask

task automatic sof_watch_end();
  sof_watch = 1'b0;
  vtnr_tb_log::info($sformatf("%s: start of frame held for %0d cycles", sof_phase, sof_watched));
endtask

// ===========================================================================
// Register checks
// ===========================================================================

// STATE bits 2:0 and FRAME_COUNT, CTRL bits 2:0, and nothing taken or sent
task automatic sof_check_waiting(logic [2:0] state, logic [2:0] ctrl, string what);
  apb.check(REG_STATE, {16'd0, 13'd0, state}, 32'hFFFF_0007, {sof_phase, ": STATE ", what});
  apb.check(REG_CTRL, {29'd0, ctrl}, 32'h0000_0007, {sof_phase, ": CTRL ", what});
  if (monitor.beats_accepted != sof_beats_before || sink.pixels_out != sof_pixels_before)
    vtnr_tb_log::error($sformatf("%s: %0d beats taken and %0d pixels sent %s", sof_phase,
                                 monitor.beats_accepted - sof_beats_before,
                                 sink.pixels_out - sof_pixels_before, what));
endtask

// Waits for the first frame to begin, then checks that the request was taken.
task automatic sof_wait_first_frame(int unsigned limit = 20000);
  int unsigned waited = 0;
  while (monitor.frames_begun == 0 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (monitor.frames_begun == 0) begin
    vtnr_tb_log::error($sformatf("%s: no frame began within %0d cycles of the release",
                                 sof_phase, limit));
    return;
  end
  vtnr_tb_log::info($sformatf("%s: first frame began %0d cycles after the release", sof_phase,
                              waited));
  apb.check(REG_STATE, {16'd1, 16'h0001}, 32'hFFFF_0007, {sof_phase, ": STATE after frame 0 began"});
  apb.check(REG_CTRL, 32'h1, 32'h0000_0007, {sof_phase, ": CTRL after frame 0 began"});
endtask

// Waits until every frame has been sent and checked, before a reset.
task automatic sof_drain();
  wait_source_idle();
  while (scoreboard.pending()) @(posedge clk);
  wait_quiet();
  monitor.pop_frames();
  check_dram_remaining();
endtask

// ===========================================================================
// Register sets
// ===========================================================================

function automatic vtnr_tb_cfg sof_set(bit block16, int unsigned area = 0);
  vtnr_tb_cfg set = small_set(area);
  set.block16 = block16;
  set.place_slots();
  return set;
endfunction

// A copy of `from` that fails the commit check for one reason
function automatic vtnr_tb_cfg sof_refused_set(vtnr_tb_cfg from, int reason, output string why,
                                                input int top_slot = -1);
  vtnr_tb_cfg  bad = from.copy();
  vtnr_tb_geom geom = new(from.width, from.height, from.block16);
  case (reason)
    0: begin
      bad.width = $urandom_range(1, 63);
      why = $sformatf("WIDTH %0d", bad.width);
    end
    1: begin
      bad.height = $urandom_range(4097, 8191);
      why = $sformatf("HEIGHT %0d", bad.height);
    end
    2: begin
      bad.search_range = ($urandom_range(0, 1) == 1) ? $urandom_range(0, 3) : $urandom_range(17, 31);
      why = $sformatf("RANGE %0d", bad.search_range);
    end
    3: begin
      bad.hist_depth = ($urandom_range(0, 1) == 1) ? 0 : $urandom_range(6, 7);
      why = $sformatf("HISTORY %0d", bad.hist_depth);
    end
    4: begin
      bad.weight = $urandom_range(257, 511);
      why = $sformatf("WEIGHT %0d", bad.weight);
    end
    5: begin
      // the last page of the slot lies at 2^40
      int slot = (top_slot >= 0) ? top_slot : $urandom_range(0, NUM_SLOTS - 1);
      bad.slot_base[slot] = 64'h100_0000_0000 - longint'(geom.slot_pages - 1) * 4096;
      why = $sformatf("slot %0d at 0x%010h, one page past 2^40", slot, bad.slot_base[slot]);
    end
    default: begin
      int first = $urandom_range(0, NUM_SLOTS - 1);
      int second = (first + $urandom_range(1, NUM_SLOTS - 1)) % NUM_SLOTS;
      bad.make_overlap(first, second);
      why = $sformatf("slots %0d and %0d overlap", first, second);
    end
  endcase
  return bad;
endfunction

// ===========================================================================
// ENABLE set before any commit
// ===========================================================================

// ENABLE is set with no commit since reset and a frame is presented. The
// TUSER beat must wait with every port idle and STATE, CTRL and STATUS at
// their waiting values. A commit then releases it, and the frame and the
// ones behind it are compared with the model. The live set is written before
// ENABLE in one pass and during the wait in the other.
task automatic sof_enable_first_pass(bit block16, bit live_first);
  string phase;

  if (live_first) phase = $sformatf("B%0d, live set written before ENABLE", block16 ? 16 : 8);
  else phase = $sformatf("B%0d, live set written during the wait", block16 ? 16 : 8);

  reset_block(10);
  cfg   = sof_set(block16);
  scene = new_scene(cfg, block16 ? SCENE_SMOOTH : SCENE_RANDOM);
  random_memory();
  source.gap_percent = 0;
  sink.ready_percent = 100;
  vtnr_tb_log::info($sformatf("%s: %s", phase, cfg.describe()));

  apb.write(REG_IRQ_ENABLE, 32'h7F);
  if (live_first) program_set(cfg);
  apb.write(REG_CTRL, CTRL_ENABLE);
  void'(send_frame(scene));
  void'(send_frame(scene));

  sof_watch_begin(phase);
  repeat ($urandom_range(2000, 5000)) @(posedge clk);
  if (!live_first) program_set(cfg);
  sof_check_waiting(3'b000, 3'b001, "with ENABLE set and no commit");
  apb.check(REG_STATUS, 32'h0, 32'h7F, {phase, ": STATUS with no commit"});
  if (irq !== 1'b0) vtnr_tb_log::error({phase, ": interrupt high with no commit"});
  repeat ($urandom_range(500, 2000)) @(posedge clk);
  sof_watch_end();

  apb.write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT);
  sof_wait_first_frame();
  send_frames(scene, 2);
endtask

task automatic test_sof_enable_first();
  bit first = $urandom_range(0, 1);
  sof_enable_first_pass(first, 1'b1);
  sof_drain();
  sof_enable_first_pass(!first, 1'b0);
endtask

// ===========================================================================
// COMMIT and FLUSH written while ENABLE is low
// ===========================================================================

// The first start of frame waits on ENABLE, so COMMIT and FLUSH stay pending
// in STATE and CTRL until ENABLE is set. Both are then cleared by the steps
// of the start of frame.
task automatic test_sof_commit_enable_low();
  reset_block(10);
  cfg   = sof_set($urandom_range(0, 1));
  scene = new_scene(cfg, SCENE_SMOOTH);
  random_memory();
  vtnr_tb_log::info(cfg.describe());

  program_set(cfg);
  void'(send_frame(scene));
  void'(send_frame(scene));
  sof_watch_begin("COMMIT with ENABLE low");
  repeat ($urandom_range(1000, 3000)) @(posedge clk);
  sof_check_waiting(3'b000, 3'b000, "before any request");

  apb.write(REG_CTRL, CTRL_COMMIT);
  repeat ($urandom_range(500, 2000)) @(posedge clk);
  sof_check_waiting(3'b010, 3'b010, "with COMMIT pending and ENABLE low");
  apb.write(REG_CTRL, CTRL_FLUSH);
  repeat ($urandom_range(500, 2000)) @(posedge clk);
  sof_check_waiting(3'b110, 3'b110, "with COMMIT and FLUSH pending and ENABLE low");
  sof_watch_end();

  apb.write(REG_CTRL, CTRL_ENABLE);
  sof_wait_first_frame();
  send_frames(scene, 2);
endtask

// ===========================================================================
// Refused commits before the first good one
// ===========================================================================

// With ENABLE set and the first start of frame waiting, two commits that
// fail the check are refused, the first with a slot one page past 2^40. Each
// sets CONFIG_ERR and clears COMMIT, and the beat keeps waiting, also after a
// good live set is written without COMMIT. A commit of that set then releases
// the beat. The good set has the same slot ending exactly at 2^40, so both
// sides of the limit are taken. STATUS is cleared after each refusal, because
// the model takes a commit only with an accepted beat and does not see the
// refused ones.
task automatic test_sof_refused_first();
  vtnr_tb_cfg  bad;
  string       why;
  int          reasons [2];
  int          top_slot;
  vtnr_tb_geom geom;

  reset_block(10);
  cfg            = sof_set($urandom_range(0, 1));
  cfg.hist_depth = $urandom_range(2, 5);
  geom           = new(cfg.width, cfg.height, cfg.block16);
  top_slot = $urandom_range(0, NUM_SLOTS - 1);
  cfg.slot_base[top_slot] = 64'h100_0000_0000 - longint'(geom.slot_pages) * 4096;
  scene = new_scene(cfg, SCENE_SMOOTH);
  random_memory();
  vtnr_tb_log::info($sformatf("%s, slot %0d at 0x%010h", cfg.describe(), top_slot,
                              cfg.slot_base[top_slot]));

  apb.write(REG_IRQ_ENABLE, 32'h1 << EV_CONFIG_ERR);
  apb.write(REG_CTRL, CTRL_ENABLE);
  void'(send_frame(scene));
  void'(send_frame(scene));
  sof_watch_begin("refused commits");
  repeat ($urandom_range(1000, 3000)) @(posedge clk);

  reasons[0] = 5;
  reasons[1] = $urandom_range(0, 5);
  if (reasons[1] == 5) reasons[1] = 6;
  foreach (reasons[i]) begin
    bad = sof_refused_set(cfg, reasons[i], why, top_slot);
    vtnr_tb_log::info($sformatf("refused commit %0d: %s", i + 1, why));
    program_set(bad);
    apb.write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT);
    repeat ($urandom_range(200, 1000)) @(posedge clk);
    apb.check(REG_STATUS, 32'h1 << EV_CONFIG_ERR, 32'h7F, {"refused commits: STATUS after ", why});
    sof_check_waiting(3'b000, 3'b001, {"after the refused commit of ", why});
    check_irq({"refused commits: after ", why});

    // a good live set alone does not release the beat
    program_set(cfg);
    repeat ($urandom_range(500, 2000)) @(posedge clk);
    sof_check_waiting(3'b000, 3'b001, "with a good live set and no new commit");
    apb.write(REG_STATUS, 32'h7F);
    apb.check(REG_STATUS, 32'h0, 32'h7F, "refused commits: STATUS after its clear");
  end
  sof_watch_end();

  apb.write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT);
  sof_wait_first_frame();
  send_frames(scene, 2);
endtask

// ===========================================================================
// ENABLE cleared while the first start of frame waits
// ===========================================================================

// ENABLE is set with no commit and then cleared again. COMMIT written while
// ENABLE is low stays pending, and live-set writes made after it are part of
// the commit, because the live set is sampled only when ENABLE lets the
// start of frame take its steps. The frame must take the later set. Its
// depth, weight, history and slot bases differ from those of the first set,
// and the scene has 16-bit samples, so the masked pixels show which set was
// taken.
task automatic test_sof_enable_cleared();
  vtnr_tb_cfg later;

  reset_block(10);
  cfg   = sof_set($urandom_range(0, 1));
  later = cfg.copy();
  later.depth_code = (cfg.depth_code + $urandom_range(1, 2)) % 3;
  later.weight     = $urandom_range(0, 256);
  later.hist_depth = $urandom_range(1, 5);
  later.area_offset = (cfg.area_offset + 64) % 256;
  later.place_slots();
  scene = new(cfg.width, cfg.height, 16, SCENE_RANDOM);
  random_memory();
  vtnr_tb_log::info($sformatf("first set %s", cfg.describe()));
  vtnr_tb_log::info($sformatf("later set %s", later.describe()));

  program_set(cfg);
  apb.write(REG_CTRL, CTRL_ENABLE);
  void'(send_frame(scene));
  void'(send_frame(scene));
  sof_watch_begin("ENABLE cleared in the wait");
  repeat ($urandom_range(1000, 3000)) @(posedge clk);
  sof_check_waiting(3'b000, 3'b001, "with ENABLE set and no commit");

  apb.write(REG_CTRL, 32'h0);
  repeat ($urandom_range(200, 1000)) @(posedge clk);
  apb.write(REG_CTRL, CTRL_COMMIT);
  repeat ($urandom_range(200, 1000)) @(posedge clk);
  sof_check_waiting(3'b010, 3'b010, "with COMMIT written after ENABLE was cleared");
  program_set(later);
  repeat ($urandom_range(500, 2000)) @(posedge clk);
  sof_check_waiting(3'b010, 3'b010, "after the later live set");
  sof_watch_end();

  apb.write(REG_CTRL, CTRL_ENABLE);
  sof_wait_first_frame();
  cfg = later;
  send_frames(scene, 2);
endtask

// ===========================================================================
// Source in mid-frame before the first commit
// ===========================================================================

// With ENABLE set and neither COMMIT nor ACTIVE, a beat between frames
// without TUSER must not be taken either. Once committed, the rest of the
// partial frame is taken and dropped, and the next TUSER starts frame 0.
task automatic test_sof_mid_start();
  reset_block(10);
  cfg   = sof_set($urandom_range(0, 1));
  scene = new_scene(cfg, SCENE_SMOOTH);
  random_memory();
  source.gap_percent = 10;
  vtnr_tb_log::info(cfg.describe());

  program_set(cfg);
  apb.write(REG_CTRL, CTRL_ENABLE);
  void'(send_frame(scene, SHAPE_MID_START));
  send_frames(scene, 2);
  sof_watch_begin("source in mid-frame");
  repeat ($urandom_range(2000, 4000)) @(posedge clk);
  sof_check_waiting(3'b000, 3'b001, "with the source in mid-frame");
  sof_watch_end();

  apb.write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT);
  sof_wait_first_frame(4 * cfg.width * cfg.height + 20000);
  send_frames(scene, 1);
endtask

// ===========================================================================
// Selection
// ===========================================================================

// runs the named test and sets known, or leaves known clear for another name
task automatic run_sof_corner_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "sof_enable_first":      test_sof_enable_first();
    "sof_commit_enable_low": test_sof_commit_enable_low();
    "sof_refused_first":     test_sof_refused_first();
    "sof_enable_cleared":    test_sof_enable_cleared();
    "sof_mid_start":         test_sof_mid_start();
    default:                 known = 1'b0;
  endcase
endtask
