// =============================================================================
// tb_tests.svh : top-level tests
// =============================================================================

vtnr_tb_cfg cfg;
vtnr_scene scene;

function automatic vtnr_scene new_scene(vtnr_tb_cfg set, scene_e kind);
  vtnr_scene created = new(set.width, set.height, set.depth_bits(), kind);
  return created;
endfunction

function automatic int unsigned frame_budget(vtnr_tb_cfg set, int unsigned pixels, int unsigned low,
                                             int unsigned high);
  int unsigned count = pixels / (set.width * set.height);
  if (frames_override != 0) return frames_override;
  if (count < low) count = low;
  if (count > high) count = high;
  return count;
endfunction

// small set for directed tests
function automatic vtnr_tb_cfg small_set(int unsigned area = 0);
  vtnr_tb_cfg set = new();
  set.area = area;
  if (!set.randomize() with {
        size_kind == SIZE_SMALL;
        width <= 128;
        height <= 96;
      })
    vtnr_tb_log::error("register set randomization failed");
  return set;
endfunction

// ===========================================================================
// Smoke
// ===========================================================================

task automatic test_smoke();
  reset_block(10);
  apb.check(REG_ID, ID_VALUE, 32'hFFFF_FFFF, "ID");
  apb.check(REG_VERSION, VERSION_VALUE, 32'hFFFF_FFFF, "VERSION");

  cfg = new();
  if (!cfg.randomize() with {
        size_kind == SIZE_SQUARE64;
        depth_code == 0;
        block16 == 1;
        hist_depth == 5;
        excl_mult == 48;
        cut_fraction == 128;
        penalty == 0;
        weight == 256;
      })
    vtnr_tb_log::error("register set randomization failed");
  scene = new_scene(cfg, SCENE_SMOOTH);
  commit_set(cfg);
  apb.write(REG_IRQ_ENABLE, 32'h1 << EV_FRAME_DONE);

  // one frame alone
  send_frames(scene, 1);
  wait_quiet();
  apb.check(REG_STATUS, 32'h1 << EV_FRAME_DONE, 32'h1 << EV_FRAME_DONE, "FRAME_DONE");
  check_irq("after the first frame");
  apb.write(REG_STATUS, 32'h7F);
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) vtnr_tb_log::error("interrupt still high after STATUS was cleared");
  apb.write(REG_IRQ_ENABLE, 32'h7F);

  // a few more with gaps on both streams
  source.gap_percent = 20;
  sink.ready_percent = 80;
  send_frames(scene, 4);
endtask

// ===========================================================================
// Random register sets
// ===========================================================================

task automatic test_random();
  int unsigned frames;
  int unsigned area = 0;
  int unsigned last_action = 0;

  reset_block($urandom_range(2, 20));
  cfg   = random_set(area);
  scene = new_scene(cfg, scene_e'($urandom_range(0, 3)));
  random_memory();
  source.gap_percent = $urandom_range(0, 40);
  sink.ready_percent = $urandom_range(50, 100);
  apb.write(REG_IRQ_ENABLE, 32'($urandom_range(0, 127)));
  commit_set(cfg);
  frames = frame_budget(cfg, 300000, 2, 8);
  vtnr_tb_log::info($sformatf(
                    "%0d frames, source gaps %0d%%, sink ready %0d%%",
                    frames,
                    source.gap_percent,
                    sink.ready_percent
                    ));

  for (int unsigned f = 0; f < frames; f++) begin
    int unsigned beats = send_frame(scene);
    if (f == 0 || f + 1 == frames || $urandom_range(0, 2) != 0) continue;

    // one action in the middle of this frame
    wait_queued_below(beats / 2);
    case ($urandom_range(
        0, 3
    ))
      0: begin
        area++;
        cfg = random_set(area);
        if (cfg.width * cfg.height > 65536) begin
          cfg.size_kind = vtnr_tb_cfg::SIZE_SMALL;
          cfg.width     = $urandom_range(64, 200);
          cfg.height    = $urandom_range(64, 128);
          cfg.place_slots();
        end
        scene = new_scene(cfg, scene_e'($urandom_range(0, 3)));
        commit_set(cfg);
      end
      1: begin
        apb.write(REG_CTRL, CTRL_ENABLE | CTRL_FLUSH);
        vtnr_tb_log::info("flush requested");
      end
      2: begin
        // same size and bases, new filter settings
        cfg.weight    = $urandom_range(0, 256);
        cfg.excl_mult = $urandom_range(0, 255);
        commit_set(cfg);
      end
      default: begin
        logic [31:0] data;
        apb.read(REG_STATUS, data);
        apb.read(REG_STATE, data);
        apb.read(REG_READ_ERR, data);
        apb.read(REG_STATS + 12'($urandom_range(0, 255) * 4), data);
      end
    endcase
  end
endtask

// ===========================================================================
// Back to back with a slow write channel
// ===========================================================================

task automatic test_slow_write();
  reset_block(10);
  cfg = new();
  if (!cfg.randomize() with {
        size_kind == SIZE_SMALL;
        width <= 128;
        height <= 96;
        hist_depth == 5;
      })
    vtnr_tb_log::error("register set randomization failed");
  scene = new_scene(cfg, SCENE_SPECKLE);
  u_mem.set_read_latency(60);
  u_mem.set_ready_percent(100, 15, 15);
  commit_set(cfg);
  send_frames(scene, frames_override != 0 ? frames_override : 10);
endtask

// ===========================================================================
// Malformed frames
// ===========================================================================

task automatic test_malformed(shape_e shape);
  reset_block(10);
  cfg   = small_set();
  scene = new_scene(cfg, SCENE_SMOOTH);
  random_memory();
  source.gap_percent = 10;
  sink.ready_percent = 90;
  commit_set(cfg);

  if (shape == SHAPE_MID_START) begin
    void'(send_frame(scene, SHAPE_MID_START));
    send_frames(scene, 3);
  end else begin
    status_must_set[EV_LENGTH_ERR] = 1'b1;
    void'(send_frame(scene));
    void'(send_frame(scene, shape));
    void'(send_frame(scene));
    void'(send_frame(scene));
    void'(send_frame(scene, shape));
    void'(send_frame(scene));
    void'(send_frame(scene));
  end
endtask

// ===========================================================================
// Sizes
// ===========================================================================

// B16 sizes off the 16 grid, then B8 sizes off the 8 grid
task automatic test_odd_sizes();
  vtnr_tb_cfg second = new();

  reset_block(10);
  cfg = new();
  if (!cfg.randomize() with {
        size_kind == SIZE_SMALL;
        block16 == 1;
        width % 16 != 0;
        height % 16 != 0;
      })
    vtnr_tb_log::error("register set randomization failed");
  second.area = 1;
  if (!second.randomize() with {
        size_kind == SIZE_SMALL;
        block16 == 0;
        width % 8 != 0;
        height % 8 != 0;
      })
    vtnr_tb_log::error("register set randomization failed");
  random_memory();
  scene = new_scene(cfg, SCENE_RANDOM);
  commit_set(cfg);
  send_frames(scene, 3);
  wait_queued_below(cfg.width * cfg.height / 2);
  commit_set(second);
  scene = new_scene(second, SCENE_SMOOTH);
  send_frames(scene, 4);
endtask

task automatic test_width_8mod16();
  vtnr_tb_cfg second = new();

  reset_block(10);
  cfg = new();
  if (!cfg.randomize() with {
        size_kind == SIZE_SMALL;
        block16 == 0;
        width % 16 == 8;
      })
    vtnr_tb_log::error("register set randomization failed");
  second.area = 1;
  if (!second.randomize() with {
        size_kind == SIZE_SMALL;
        block16 == 0;
        width % 16 == 8;
        height % 8 != 0;
      })
    vtnr_tb_log::error("register set randomization failed");
  random_memory();
  scene = new_scene(cfg, SCENE_SPECKLE);
  commit_set(cfg);
  send_frames(scene, 4);
  wait_queued_below(cfg.width * cfg.height / 2);
  commit_set(second);
  scene = new_scene(second, SCENE_RANDOM);
  send_frames(scene, 4);
endtask

// Thin frames at the size limits. The frame count is kept low so that the
// run stays short.
task automatic test_thin(bit wide);
  reset_block(10);
  cfg = new();
  if (!cfg.randomize() with {
        size_kind == (wide ? SIZE_WIDE : SIZE_TALL);
        (wide) -> width == 4096 && height == 64;
        (!wide) -> width == 64 && height == 4096;
      })
    vtnr_tb_log::error("register set randomization failed");
  scene = new_scene(cfg, SCENE_SMOOTH);
  random_memory();
  commit_set(cfg);
  send_frames(scene, frames_override != 0 ? frames_override : 2);
endtask

// ===========================================================================
// All candidates equal
// ===========================================================================

task automatic test_equal_candidates();
  reset_block(10);
  cfg = new();
  if (!cfg.randomize() with {
        size_kind == SIZE_SMALL;
        width <= 160;
        height <= 96;
        hist_depth == 5;
      })
    vtnr_tb_log::error("register set randomization failed");
  scene = new_scene(cfg, SCENE_STATIC);
  scoreboard.check_identity = 1'b1;
  scoreboard.identity_pix = new[cfg.width * cfg.height];
  foreach (scoreboard.identity_pix[i]) scoreboard.identity_pix[i] = scene.masked(scene.base[i]);
  random_memory();
  commit_set(cfg);
  send_frames(scene, 7);
endtask

// ===========================================================================
// Back pressure
// ===========================================================================

task automatic test_sink_hold();
  int unsigned beats;

  reset_block(10);
  cfg   = small_set();
  scene = new_scene(cfg, SCENE_SMOOTH);
  perf.configure(cfg.width, cfg.height, cfg.block(), 0);
  perf_inflight_only = 1'b1;
  perf_label = "output held low";
  commit_set(cfg);
  for (int f = 0; f < 6; f++) begin
    beats = send_frame(scene);
    if (f == 1 || f == 3) begin
      wait_queued_below(beats / 2);
      sink.hold = 1'b1;
      repeat (f == 1 ? 20000 : 40000) @(posedge clk);
      sink.hold = 1'b0;
    end
  end
endtask

task automatic test_stall70();
  reset_block(10);
  cfg   = small_set();
  scene = new_scene(cfg, SCENE_RANDOM);
  random_memory();
  source.gap_percent = 30;
  sink.ready_percent = 70;
  perf.configure(cfg.width, cfg.height, cfg.block(), 0);
  perf_inflight_only = 1'b1;
  perf_label = "70% video stalls";
  commit_set(cfg);
  send_frames(scene, 6);
endtask

// AWREADY or WREADY held low for three block rows in the middle of frame 2
task automatic test_write_hold(bit hold_data);
  int unsigned beats;

  reset_block(10);
  cfg   = small_set();
  scene = new_scene(cfg, SCENE_SMOOTH);
  commit_set(cfg);
  for (int f = 0; f < 6; f++) begin
    beats = send_frame(scene);
    if (f == 2) begin
      wait_queued_below(beats / 2);
      if (hold_data) u_mem.set_ready_percent(100, 100, 0);
      else u_mem.set_ready_percent(100, 0, 100);
      repeat (3 * cfg.block() * cfg.width + 2000) @(posedge clk);
      u_mem.set_ready_percent(100, 100, 100);
    end
  end
endtask

// ===========================================================================
// Memory errors
// ===========================================================================

function automatic vtnr_tb_cfg error_set();
  vtnr_tb_cfg set = new();
  if (!set.randomize() with {
        size_kind == SIZE_SMALL;
        width == 96;
        height == 96;
        block16 == 1;
        hist_depth == 5;
      })
    vtnr_tb_log::error("register set randomization failed");
  return set;
endfunction

// sixteen lines of one strip of the frame stored in `slot`
function automatic void strip_range(vtnr_tb_cfg set, int slot, int unsigned strip,
                                    int unsigned line, output longint unsigned low,
                                    output longint unsigned high);
  vtnr_tb_geom geom = new(set.width, set.height, set.block16);
  low  = set.slot_base[slot] + (longint'(strip) * geom.height_pad + line) * 32;
  high = low + 16 * 32;
endfunction

task automatic test_read_error();
  longint unsigned       low;
  longint unsigned       high;
  logic            [1:0] resp = (seed % 2 == 1) ? 2'b11 : 2'b10;

  reset_block(10);
  cfg   = error_set();
  scene = new_scene(cfg, SCENE_SMOOTH);
  commit_set(cfg);
  apb.write(REG_IRQ_ENABLE, 32'h1 << EV_READ_ERR);
  send_frames(scene, 2);
  wait_quiet();

  // frame 2 reads a failing burst of frame 1 as its reference index 0
  strip_range(cfg, 1, 1, 32, low, high);
  u_mem.add_error_range(1'b0, low, high, resp);
  model.add_read_error(low, high, int'(resp));
  vtnr_tb_log::info($sformatf("reads of [0x%010h, 0x%010h) answer %0d", low, high, resp));
  send_frames(scene, 1);
  wait_quiet();
  apb.check(REG_STATUS, 32'h1 << EV_READ_ERR, 32'h1 << EV_READ_ERR, "READ_ERR bit");
  apb.check(REG_READ_ERR, {9'b0, 3'd1, resp, 2'd0, 16'd2}, 32'h007F_FFFF, "record of frame 2");
  check_irq("after the read error");
  status_must_set[EV_READ_ERR] = 1'b1;

  // frame 4 reads it last, as reference index 2
  send_frames(scene, 2);
  wait_quiet();
  apb.check(REG_READ_ERR, {9'b0, 3'd1, resp, 2'd2, 16'd4}, 32'h007F_FFFF, "record of frame 4");
endtask

task automatic test_write_error();
  longint unsigned       low;
  longint unsigned       high;
  logic            [1:0] resp = (seed % 2 == 1) ? 2'b10 : 2'b11;

  reset_block(10);
  cfg   = error_set();
  scene = new_scene(cfg, SCENE_SMOOTH);
  commit_set(cfg);
  apb.write(REG_IRQ_ENABLE, 32'h1 << EV_WRITE_ERR);
  send_frames(scene, 2);
  wait_quiet();

  strip_range(cfg, 2, 0, 48, low, high);
  u_mem.add_error_range(1'b1, low, high, resp);
  model.add_write_error(low, high, int'(resp));
  vtnr_tb_log::info($sformatf("writes to [0x%010h, 0x%010h) answer %0d", low, high, resp));
  send_frames(scene, 4);
  wait_quiet();
  apb.check(REG_STATUS, 32'h1 << EV_WRITE_ERR, 32'h1 << EV_WRITE_ERR, "WRITE_ERR bit");
  apb.check(REG_WRITE_ERR, {9'b0, 3'd2, resp, 2'd0, 16'd2}, 32'h007C_FFFF, "record of frame 2");
  check_irq("after the write error");
  status_must_set[EV_WRITE_ERR] = 1'b1;
endtask

// ===========================================================================
// Size change and flush with reads in flight
// ===========================================================================

task automatic test_size_change();
  vtnr_tb_cfg second;

  reset_block(10);
  cfg = small_set();
  second = small_set(1);
  if (second.width == cfg.width && second.height == cfg.height) begin
    second.width = (cfg.width == 64) ? 80 : cfg.width - 8;
    second.place_slots();
  end
  scene = new_scene(cfg, SCENE_SMOOTH);
  u_mem.set_read_latency(200);
  u_mem.set_reorder(1'b1);
  commit_set(cfg);
  send_frames(scene, 3);
  wait_queued_below(cfg.width * cfg.height / 2);
  wait_reads_in_flight();
  commit_set(second);
  scene = new_scene(second, SCENE_SMOOTH);
  send_frames(scene, 3);
endtask

task automatic test_flush();
  reset_block(10);
  cfg   = small_set();
  scene = new_scene(cfg, SCENE_SPECKLE);
  u_mem.set_read_latency(200);
  u_mem.set_reorder(1'b1);
  commit_set(cfg);
  send_frames(scene, 3);
  wait_queued_below(cfg.width * cfg.height / 2);
  wait_reads_in_flight();
  apb.write(REG_CTRL, CTRL_ENABLE | CTRL_FLUSH);
  apb.check(REG_STATE, 32'h4, 32'h4, "FLUSH pending");
  apb.check(REG_CTRL, 32'h5, 32'h7, "CTRL with FLUSH pending");
  send_frames(scene, 3);
endtask

// ===========================================================================
// Refused commits
// ===========================================================================

task automatic test_commit_overlap();
  vtnr_tb_cfg  bad;
  vtnr_tb_cfg  second;
  int unsigned beats;

  reset_block(10);
  cfg   = small_set();
  scene = new_scene(cfg, SCENE_SMOOTH);

  // first commit refused, the offered frame must wait
  bad   = cfg.copy();
  bad.make_overlap(2, 3);
  commit_set(bad);
  void'(send_frame(scene));
  repeat (3000) @(posedge clk);
  if (monitor.beats_accepted != 0)
    vtnr_tb_log::error($sformatf(
                       "%0d beats accepted after a refused first commit", monitor.beats_accepted));
  apb.check(REG_STATUS, 32'h1 << EV_CONFIG_ERR, 32'h1 << EV_CONFIG_ERR, "CONFIG_ERR bit");
  apb.check(REG_STATE, 32'h0, 32'h7, "STATE after the refused commit");
  apb.write(REG_STATUS, 32'h7F);

  // a good commit releases the waiting frame
  commit_set(cfg);
  send_frames(scene, 2);

  // a second refused commit in mid-run keeps the old set
  second = small_set(1);
  second.width = (cfg.width == 64) ? 72 : cfg.width - 8;
  second.place_slots();
  second.make_overlap(4, 0);
  beats = send_frame(scene);
  wait_queued_below(beats / 2);
  begin
    int unsigned begun = monitor.frames_begun;
    commit_set(second);
    send_frames(scene, 2);
    while (monitor.frames_begun == begun) @(posedge clk);
    if (!model.last_commit_refused()) vtnr_tb_log::error("the model took the overlapping commit");
  end
  status_extra[EV_CONFIG_ERR]    = 1'b1;
  status_must_set[EV_CONFIG_ERR] = 1'b1;
endtask

// ===========================================================================
// First cycles after reset
// ===========================================================================

// The source presents a start of frame throughout the reset and in the first
// cycle after it. The block must hold it until enabled and committed.
task automatic test_sof_first_cycle();
  cfg   = small_set();
  scene = new_scene(cfg, SCENE_SMOOTH);
  reset_block(2);
  rst_n <= 1'b0;
  void'(send_frame(scene));
  reset_block(10, 1'b1);
  repeat (500) @(posedge clk);
  if (monitor.beats_accepted != 0)
    vtnr_tb_log::error($sformatf("%0d beats accepted before any commit", monitor.beats_accepted));
  commit_set(cfg);
  send_frames(scene, 3);
endtask

task automatic test_apb_first_cycle();
  logic [31:0] data;
  logic        slverr;

  // read in the first cycle after reset
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  apb.transfer(1'b0, REG_ID, '0, '0, data, slverr, 1'b0);
  if (data !== ID_VALUE)
    vtnr_tb_log::error($sformatf("ID read in the first cycle after reset gave 0x%08h", data));

  // write in the first cycle after reset
  cfg = small_set();
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (5) @(posedge clk);
  model.reset();
  monitor.reset();
  rst_n <= 1'b1;
  apb.transfer(1'b1, REG_SIZE, cfg.size_word(), 4'hF, data, slverr, 1'b0);
  apb.check(REG_SIZE, cfg.size_word(), 32'hFFFF_FFFF, "SIZE written in the first cycle");

  scene = new_scene(cfg, SCENE_SMOOTH);
  commit_set(cfg);
  send_frames(scene, 3);
endtask

// ===========================================================================
// Reset in mid-traffic
// ===========================================================================

task automatic test_reset_midtraffic();
  int unsigned beats;

  reset_block(10);
  cfg = small_set();
  // at least one reference, so that reads are in flight at the reset
  cfg.hist_depth = $urandom_range(2, 5);
  scene = new_scene(cfg, SCENE_SMOOTH);
  random_memory();
  source.gap_percent = 10;
  commit_set(cfg);
  send_frames(scene, 2);
  beats = send_frame(scene);
  void'(send_frame(scene));
  wait_queued_below(beats / 2 + cfg.width * cfg.height);
  wait_reads_in_flight();
  reset_block($urandom_range(1, 20));

  // recovery with a new set
  cfg   = small_set(1);
  scene = new_scene(cfg, SCENE_RANDOM);
  random_memory();
  commit_set(cfg);
  send_frames(scene, 4);
endtask

// ===========================================================================
// Enable
// ===========================================================================

task automatic test_enable_midframe();
  int unsigned beats;

  reset_block(10);
  cfg   = small_set();
  scene = new_scene(cfg, SCENE_SMOOTH);

  // committed but not enabled while the source is in mid-frame
  commit_set(cfg, 1'b0);
  void'(send_frame(scene, SHAPE_MID_START));
  send_frames(scene, 2);
  repeat (500) @(posedge clk);
  if (monitor.beats_accepted != 0)
    vtnr_tb_log::error($sformatf("%0d beats accepted while ENABLE was low", monitor.beats_accepted
                       ));
  apb.write(REG_CTRL, CTRL_ENABLE);

  // disabled in mid-frame: this frame completes, the next one waits
  beats = send_frame(scene);
  void'(send_frame(scene));
  wait_queued_below(beats / 2 + cfg.width * cfg.height);
  apb.write(REG_CTRL, 32'h0);
  while (source.queued() > cfg.width * cfg.height) @(posedge clk);
  begin
    int unsigned begun = monitor.frames_begun;
    repeat (3000) @(posedge clk);
    if (monitor.frames_begun != begun) vtnr_tb_log::error("a frame started while ENABLE was low");
  end
  apb.write(REG_CTRL, CTRL_ENABLE);
  send_frames(scene, 1);
endtask

// ===========================================================================
// Registers and interrupt
// ===========================================================================

task automatic test_registers();
  logic [11:0] rw_regs [$] = '{
      REG_SIZE, REG_FORMAT, REG_FILTER, REG_BLEND, REG_SPATIAL, REG_SPATIAL_EDGE, REG_IRQ_ENABLE
  };
  logic [31:0] rw_masks[$] = '{
      32'h1FFF_1FFF, 32'h0077_1F13, 32'h00FF_FFFF, 32'h0000_01FF, 32'h01FF_0001, 32'h00FF_FFFF, 32'hFF
  };
  logic [31:0] resets  [$] = '{
      32'h0040_0040, 32'h0015_1010, 32'h0008_8030, 32'h0000_0100, 32'h0100_0000, 32'h0040_0020, 32'h0
  };
  logic [31:0] data;

  expect_frames = 1'b0;
  expect_active = 1'b0;
  reset_block(10);

  // identity and reset values
  apb.check(REG_ID, ID_VALUE, 32'hFFFF_FFFF, "ID");
  apb.check(REG_VERSION, VERSION_VALUE, 32'hFFFF_FFFF, "VERSION");
  apb.check(REG_ID | 12'h3, ID_VALUE, 32'hFFFF_FFFF, "ID with address bits 1:0 set");
  foreach (rw_regs[i]) apb.check(rw_regs[i], resets[i], 32'hFFFF_FFFF, "reset value");
  apb.check(REG_CTRL, 32'h0, 32'hFFFF_FFFF, "CTRL reset value");
  apb.check(REG_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS reset value");
  apb.check(REG_STATE, 32'h0, 32'hFFFF_FFFF, "STATE reset value");
  apb.check(REG_READ_ERR, 32'h0, 32'hFFFF_FFFF, "READ_ERR reset value");
  apb.check(REG_WRITE_ERR, 32'h0, 32'hFFFF_FFFF, "WRITE_ERR reset value");
  for (int i = 0; i < 2 * NUM_SLOTS; i++)
    apb.check(REG_SLOT_BASE + 12'(4 * i), 32'h0, 32'hFFFF_FFFF, "slot base reset value");

  // read-write fields
  foreach (rw_regs[i]) begin
    apb.write(rw_regs[i], 32'hFFFF_FFFF);
    apb.check(rw_regs[i], rw_masks[i], 32'hFFFF_FFFF, "all ones written");
    data = $urandom;
    apb.write(rw_regs[i], data);
    apb.check(rw_regs[i], data & rw_masks[i], 32'hFFFF_FFFF, "random value written");
  end
  for (int i = 0; i < NUM_SLOTS; i++) begin
    apb.write(REG_SLOT_BASE + 12'(8 * i), 32'hFFFF_FFFF);
    apb.write(REG_SLOT_BASE + 12'(8 * i + 4), 32'hFFFF_FFFF);
    apb.check(REG_SLOT_BASE + 12'(8 * i), 32'hFFFF_F000, 32'hFFFF_FFFF, "SLOT_LO all ones");
    apb.check(REG_SLOT_BASE + 12'(8 * i + 4), 32'h0000_00FF, 32'hFFFF_FFFF, "SLOT_HI all ones");
  end

  // byte strobes
  apb.write(REG_SIZE, 32'h0000_0000);
  apb.write(REG_SIZE, 32'h1234_5678, 4'b0001);
  apb.check(REG_SIZE, 32'h0000_0078, 32'hFFFF_FFFF, "SIZE byte 0 written");
  apb.write(REG_SIZE, 32'h1234_5678, 4'b0100);
  apb.check(REG_SIZE, 32'h0034_0078, 32'hFFFF_FFFF, "SIZE byte 2 written");
  apb.write(REG_SIZE, 32'hFFFF_FFFF, 4'b1010);
  apb.check(REG_SIZE, 32'h1F34_1F78, 32'hFFFF_FFFF, "SIZE bytes 1 and 3 written");
  apb.write(REG_FILTER, 32'h0012_3456);
  apb.write(REG_FILTER, 32'hFFFF_FFFF, 4'b0000);
  apb.check(REG_FILTER, 32'h0012_3456, 32'hFFFF_FFFF, "FILTER after a write with no strobe");

  // read-only registers and unmapped addresses
  apb.write(REG_ID, 32'h0);
  apb.write(REG_VERSION, 32'h0);
  apb.write(REG_STATE, 32'hFFFF_FFFF);
  apb.write(REG_READ_ERR, 32'hFFFF_FFFF);
  apb.write(REG_WRITE_ERR, 32'hFFFF_FFFF);
  apb.write(REG_STATS, 32'hFFFF_FFFF);
  apb.write(REG_STATS + 12'h3FC, 32'hFFFF_FFFF);
  apb.check(REG_ID, ID_VALUE, 32'hFFFF_FFFF, "ID after a write");
  apb.check(REG_STATE, 32'h0, 32'hFFFF_FFFF, "STATE after a write");
  apb.read(12'h038, data);
  apb.read(12'h03C, data);
  apb.read(12'h070, data);
  apb.read(12'h3FC, data);
  apb.write(12'h038, 32'hFFFF_FFFF);
  apb.write(12'h3FC, 32'hFFFF_FFFF);

  // statistics window reads zero before the first frame
  for (int i = 0; i < 256; i++) apb.check(REG_STATS + 12'(4 * i), 32'h0, 32'hFFFF_FFFF, "STATS");

  // requests without a start of frame stay pending
  apb.write(REG_CTRL, CTRL_ENABLE);
  apb.check(REG_CTRL, 32'h1, 32'hFFFF_FFFF, "ENABLE");
  apb.write(REG_CTRL, CTRL_COMMIT | CTRL_FLUSH);
  apb.check(REG_CTRL, 32'h6, 32'hFFFF_FFFF, "COMMIT and FLUSH pending, ENABLE cleared");
  apb.check(REG_STATE, 32'h6, 32'hFFFF_FFFF, "STATE with COMMIT and FLUSH pending");
  apb.write(REG_CTRL, 32'h0);
  apb.check(REG_CTRL, 32'h6, 32'hFFFF_FFFF, "writing 0 leaves requests pending");

  // nothing to clear, nothing to signal
  apb.write(REG_IRQ_ENABLE, 32'h7F);
  apb.write(REG_STATUS, 32'h7F);
  apb.check(REG_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS");
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) vtnr_tb_log::error("interrupt high with STATUS zero");

  // a reset clears the requests
  reset_block(5);
  apb.check(REG_CTRL, 32'h0, 32'hFFFF_FFFF, "CTRL after reset");
  apb.check(REG_IRQ_ENABLE, 32'h0, 32'hFFFF_FFFF, "IRQ_ENABLE after reset");
endtask

task automatic test_irq();
  reset_block(10);
  cfg   = small_set();
  scene = new_scene(cfg, SCENE_SMOOTH);
  commit_set(cfg);
  apb.write(REG_IRQ_ENABLE, 32'h1 << EV_FRAME_DONE);
  send_frames(scene, 1);
  wait_quiet();

  // enable, disable and clear, each seen one cycle after the write
  repeat (2) @(posedge clk);
  if (irq !== 1'b1) vtnr_tb_log::error("interrupt low with FRAME_DONE set and enabled");
  apb.write(REG_IRQ_ENABLE, 32'h0);
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) vtnr_tb_log::error("interrupt high after IRQ_ENABLE was cleared");
  apb.write(REG_IRQ_ENABLE, 32'h1 << EV_FRAME_DONE);
  repeat (2) @(posedge clk);
  if (irq !== 1'b1) vtnr_tb_log::error("interrupt low after IRQ_ENABLE was set again");
  apb.write(REG_STATUS, 32'h1 << EV_LENGTH_ERR);
  repeat (2) @(posedge clk);
  if (irq !== 1'b1) vtnr_tb_log::error("clearing another STATUS bit dropped the interrupt");
  apb.write(REG_STATUS, 32'h1 << EV_FRAME_DONE);
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) vtnr_tb_log::error("interrupt high after FRAME_DONE was cleared");
  scoreboard.clear_events();

  // a malformed frame raises LENGTH_ERR
  apb.write(REG_IRQ_ENABLE, 32'h1 << EV_LENGTH_ERR);
  void'(send_frame(scene, SHAPE_SHORT_LINE));
  void'(send_frame(scene));
  wait_quiet();
  apb.check(REG_STATUS, 32'h1 << EV_LENGTH_ERR, 32'h1 << EV_LENGTH_ERR, "LENGTH_ERR bit");
  check_irq("after a malformed frame");
  status_must_set[EV_LENGTH_ERR] = 1'b1;
endtask

// ===========================================================================
// Throughput and latency
// ===========================================================================

// Frames of the given size back to back, with the memory conditions of the
// throughput target. Periods are taken once the history list is full. The
// content moves by whole pixels unless +motion names a conflict pattern, and
// +content=speckle replaces it with flat speckle that is new in every frame.
task automatic test_throughput();
  int unsigned      width = 512;
  int unsigned      height = 512;
  int unsigned      block16 = 1;
  int unsigned      stall = 0;
  int unsigned      judge = 1;
  int unsigned      range = 16;
  int unsigned      penalty = vtnr_pkg::PENALTY_RESET;
  string            motion = "global";
  string            content = "texture";
  int unsigned      dram_hold = 0;
  int unsigned      frames;
  vtnr_motion_scene moving;

  void'($value$plusargs("width=%d", width));
  void'($value$plusargs("dram_hold=%d", dram_hold));
  void'($value$plusargs("latency_before=%d", perf.latency_before));
  void'($value$plusargs("height=%d", height));
  void'($value$plusargs("block16=%d", block16));
  void'($value$plusargs("stall=%d", stall));
  void'($value$plusargs("judge=%d", judge));
  void'($value$plusargs("range=%d", range));
  void'($value$plusargs("motion=%s", motion));
  void'($value$plusargs("content=%s", content));
  reset_block(10);
  cfg = new();
  if (!cfg.randomize() with {
        size_kind == SIZE_SMALL;
        depth_code == 1;
        hist_depth == 5;
        excl_mult == 48;
        cut_fraction == 128;
        weight == 256;
      })
    vtnr_tb_log::error("register set randomization failed");
  void'($value$plusargs("penalty=%d", penalty));
  cfg.width        = width;
  cfg.height       = height;
  cfg.block16      = block16[0];
  cfg.search_range = range;
  cfg.penalty      = penalty;
  cfg.place_slots();

  if (content == "speckle") begin
    moving = new(width, height, cfg.depth_bits(), 0);
    moving.speckle_percent = 100;
  end else begin
    moving = new(width, height, cfg.depth_bits());
    moving.speckle_percent = 30;
  end
  case (motion)
    "global": moving.set_steps('{8, -4, -8, 4}, '{4, 8, -4, -8});
    "opposite": begin
      moving.motion = MOTION_OPPOSITE;
      moving.set_steps('{4}, '{16});
    end
    "rotation": begin
      moving.motion     = MOTION_ROTATION;
      moving.angle_step = 0.01;
    end
    "none": ;
    default: vtnr_tb_log::error($sformatf("unknown motion %s", motion));
  endcase
  scene = moving;

  u_mem.set_read_latency(200);
  u_mem.set_ready_percent(70, 70, 70);
  u_mem.set_resp_gap_percent(0, 0);
  if (stall != 0) begin
    source.gap_percent = 30;
    sink.ready_percent = 70;
  end
  frames = frames_override != 0 ? frames_override : 8;
  perf.configure(width, height, cfg.block(), 4);
  perf_judge = (stall == 0) && (judge != 0) && (dram_hold == 0);
  perf_label = $sformatf("%0dx%0d block %0d range %0d penalty %0d %s %s", width, height,
                         cfg.block(), cfg.search_range, cfg.penalty, content, motion);
  if (cfg.sp_enable) perf_label = {perf_label, " spatial filter on"};
  if (stall != 0) perf_label = {perf_label, " with 70% video stalls"};
  if (perf_judge) perf.limit_expect = 0;
  commit_set(cfg);
  if (dram_hold == 0) begin
    send_frames(scene, frames);
    return;
  end

  // Read addresses refused for a while in mid-run, so the chain falls behind
  // the input and the in-flight limit must hold the input back.
  perf_label = $sformatf("%s, ARREADY low for %0d cycles in frame 5", perf_label, dram_hold);
  perf.limit_expect = 1;
  for (int unsigned f = 0; f < frames; f++) begin
    int unsigned beats = send_frame(scene);
    if (f != 5) continue;
    wait_queued_below(beats - width * height / 4);
    u_mem.set_ready_percent(0, 70, 70);
    repeat (dram_hold) @(posedge clk);
    u_mem.set_ready_percent(70, 70, 70);
  end
endtask

// ===========================================================================
// New slot bases in mid-run
// ===========================================================================

bit base_switched = 1'b0;
int unsigned old_range_hits = 0;
int unsigned start_held_cycles = 0;

function automatic bit hits_old_slots(vtnr_tb_cfg old_set, longint unsigned addr, int unsigned len);
  vtnr_tb_geom     geom = new(old_set.width, old_set.height, old_set.block16);
  longint unsigned span = longint'(geom.slot_pages) * 4096;
  longint unsigned last = addr + (longint'(len) + 1) * 32;
  foreach (old_set.slot_base[s])
  if (addr < old_set.slot_base[s] + span && last > old_set.slot_base[s]) return 1'b1;
  return 1'b0;
endfunction

// Runs from the commit of the new bases to the end of the test. AXI fields
// are sampled at the edge, the memory counters one step after it, so that a
// response completed at the accepting edge counts as answered.
task automatic watch_base_change(vtnr_tb_cfg old_set, int unsigned frames_before);
  int unsigned pixels = old_set.width * old_set.height;
  forever begin
    bit              start;
    bit              read_taken;
    bit              write_taken;
    longint unsigned read_addr;
    longint unsigned write_addr;
    int unsigned     read_len;
    int unsigned     write_len;

    @(posedge clk);
    if (rst_n !== 1'b1) continue;
    start = !base_switched && s_if.tvalid === 1'b1 && s_if.tready === 1'b1 && s_if.tuser === 1'b1;
    if (!base_switched && s_if.tvalid === 1'b1 && s_if.tready !== 1'b1 && s_if.tuser === 1'b1 &&
        u_mem.reads_outstanding() + u_mem.writes_outstanding() != 0)
      start_held_cycles++;
    read_taken = arvalid === 1'b1 && arready === 1'b1;
    write_taken = awvalid === 1'b1 && awready === 1'b1;
    read_addr = longint'(araddr);
    write_addr = longint'(awaddr);
    read_len = int'(arlen);
    write_len = int'(awlen);

    if (start) begin
      int unsigned reads;
      int unsigned writes;
      #1;
      base_switched = 1'b1;
      reads = u_mem.reads_outstanding();
      writes = u_mem.writes_outstanding();
      vtnr_tb_log::info($sformatf(
                        "first start of frame on the new bases at cycle %0d, %0d reads and %0d writes outstanding, %0d pixels output",
                        s_if.cycle,
                        reads,
                        writes,
                        sink.pixels_out
                        ));
      if (reads != 0 || writes != 0)
        vtnr_tb_log::error($sformatf(
                           "config %s: frame %0d started on new slot bases with %0d reads and %0d writes of the old bases outstanding",
                           old_set.describe(),
                           frames_before,
                           reads,
                           writes
                           ));
      if (sink.pixels_out < longint'(frames_before) * pixels)
        vtnr_tb_log::error($sformatf(
                           "config %s: frame %0d started on new slot bases with %0d of the %0d pixels of earlier frames sent",
                           old_set.describe(),
                           frames_before,
                           sink.pixels_out,
                           frames_before * pixels
                           ));
      if (monitor.frames_begun != frames_before + 1)
        vtnr_tb_log::error($sformatf(
                           "the first start of frame after the commit is frame %0d, expected %0d",
                           monitor.frames_begun - 1,
                           frames_before
                           ));
      if (model.history_length() != 0)
        vtnr_tb_log::error(
            $sformatf("model holds %0d history frames after the base change", model.history_length()
            ));
    end

    if (base_switched) begin
      if (read_taken && hits_old_slots(old_set, read_addr, read_len)) begin
        if (old_range_hits == 0)
          vtnr_tb_log::error($sformatf(
                             "config %s: read burst 0x%010h length %0d in an old slot after the new bases took effect",
                             old_set.describe(),
                             read_addr,
                             read_len + 1
                             ));
        old_range_hits++;
      end
      if (write_taken && hits_old_slots(old_set, write_addr, write_len)) begin
        if (old_range_hits == 0)
          vtnr_tb_log::error($sformatf(
                             "config %s: write burst 0x%010h length %0d in an old slot after the new bases took effect",
                             old_set.describe(),
                             write_addr,
                             write_len + 1
                             ));
        old_range_hits++;
      end
    end
  end
endtask

task automatic test_base_change();
  vtnr_tb_cfg  moved;
  int unsigned beats;
  int unsigned frames_before;
  int unsigned reads;

  reset_block(10);
  cfg = new();
  if (!cfg.randomize() with {
        size_kind == SIZE_SMALL;
        width <= 128;
        height <= 96;
        hist_depth == 5;
      })
    vtnr_tb_log::error("register set randomization failed");
  scene = new_scene(cfg, SCENE_SMOOTH);
  u_mem.set_read_latency(200);
  u_mem.set_ready_percent(70, 70, 70);
  u_mem.set_resp_gap_percent(10, 10);
  u_mem.set_reorder(1'b1);
  commit_set(cfg);

  // history full from frame 4, new bases committed in mid-frame 5
  send_frames(scene, 5);
  beats = send_frame(scene);
  wait_queued_below(beats / 2);
  wait_reads_in_flight();
  moved      = cfg.copy();
  moved.area = 1;
  moved.place_slots();
  frames_before = monitor.frames_begun;
  reads = u_mem.reads_outstanding();
  if (reads == 0) vtnr_tb_log::error("no read in flight when the new slot bases were written");
  fork
    watch_base_change(cfg, frames_before);
  join_none
  commit_set(moved);

  send_frames(scene, 5);
  wait_source_idle();
  if (!base_switched) vtnr_tb_log::error("no start of frame was accepted on the new slot bases");
  vtnr_tb_log::info($sformatf(
                    "start of frame held for %0d cycles with bursts outstanding, %0d bursts addressed the old slots after the change",
                    start_held_cycles,
                    old_range_hits
                    ));
  cfg = moved;
endtask

// ===========================================================================
// Outcome independent of memory timing
// ===========================================================================

// The slots are cleared between the two passes so that the second pass
// starts from the same memory content as the first.
function automatic void clear_slots(vtnr_tb_cfg set);
  vtnr_tb_geom geom = new(set.width, set.height, set.block16);
  foreach (set.slot_base[s])
  for (int unsigned w = 0; w < geom.slot_pages * 128; w++)
  u_mem.write_word(set.slot_base[s] + longint'(w) * 32, '0);
endfunction

function automatic string slot_region(vtnr_tb_geom geom, longint unsigned offset);
  if (offset < longint'(geom.frame_pages) * 4096) return "frame region";
  if (offset < longint'(geom.frame_pages + geom.dec_pages) * 4096) return "decimated region";
  return "field region";
endfunction

task automatic drain_pass();
  wait_source_idle();
  monitor.end_of_input();
  while (scoreboard.pending()) @(posedge clk);
  wait_quiet();
  monitor.pop_frames();
  repeat (200) @(posedge clk);
  check_dram_remaining();
endtask

task automatic test_timing_independence();
  pix_array_t                       inputs         [$];
  beat_t                            first_out      [$];
  logic            [AXI_DATA_W-1:0] first_slots    [$];
  logic            [          31:0] first_status;
  logic            [          31:0] first_read_err;
  longint unsigned                  low;
  longint unsigned                  high;
  vtnr_tb_geom                      geom;

  reset_block(10);
  cfg   = error_set();
  geom  = new(cfg.width, cfg.height, cfg.block16);
  scene = new_scene(cfg, SCENE_SPECKLE);
  repeat (6) inputs.push_back(scene.next_frame());

  // frames 2 to 5 read this strip of frame 1 as reference index 0 to 3
  strip_range(cfg, 1, 1, 32, low, high);
  u_mem.add_error_range(1'b0, low, high, 2'b10);
  model.add_read_error(low, high, 2);
  vtnr_tb_log::info($sformatf("reads of [0x%010h, 0x%010h) answer SLVERR", low, high));

  for (int pass = 0; pass < 2; pass++) begin
    logic [31:0] status;
    logic [31:0] read_err;

    if (pass == 0) begin
      u_mem.set_read_latency(20);
      u_mem.set_ready_percent(100, 100, 100);
      u_mem.set_resp_gap_percent(0, 0);
      u_mem.set_reorder(1'b0);
    end else begin
      reset_block(10);
      clear_slots(cfg);
      u_mem.set_read_latency(200);
      u_mem.set_ready_percent(70, 70, 70);
      u_mem.set_resp_gap_percent(30, 30);
      u_mem.set_reorder(1'b1);
    end
    vtnr_tb_log::info($sformatf("pass %0d", pass));
    sink.kept.delete();
    sink.keep = 1'b1;
    apb.write(REG_IRQ_ENABLE, 32'h1 << EV_READ_ERR);
    commit_set(cfg);
    foreach (inputs[f]) begin
      int where;
      source.push(vtnr_scene::build(inputs[f], cfg.width, cfg.height, SHAPE_NORMAL, where));
    end
    drain_pass();
    sink.keep = 1'b0;

    // registers against the model
    apb.read(REG_STATUS, status);
    apb.read(REG_READ_ERR, read_err);
    begin
      bit [6:0] required = scoreboard.events_seen;
      bit [6:0] allowed = required | scoreboard.events_optional;
      if ((status[6:0] & required) !== required || (status[6:0] & ~allowed) != 0)
        vtnr_tb_log::error($sformatf(
                           "pass %0d: STATUS 0x%02h, expected 0x%02h, optional 0x%02h",
                           pass,
                           status[6:0],
                           required,
                           scoreboard.events_optional
                           ));
    end
    if (status[EV_READ_ERR] !== 1'b1)
      vtnr_tb_log::error($sformatf("pass %0d: READ_ERR not set in STATUS", pass));

    if (pass == 0) begin
      first_out = sink.kept;
      first_status = status;
      first_read_err = read_err;
      foreach (cfg.slot_base[s])
      for (int unsigned w = 0; w < geom.slot_pages * 128; w++)
      first_slots.push_back(u_mem.read_word(cfg.slot_base[s] + longint'(w) * 32));
      continue;
    end

    // second pass against the first
    if (status !== first_status)
      vtnr_tb_log::error($sformatf(
                         "config %s: STATUS 0x%08h with 20-cycle reads, 0x%08h with slow memory",
                         cfg.describe(),
                         first_status,
                         status
                         ));
    if (read_err !== first_read_err)
      vtnr_tb_log::error($sformatf(
                         "config %s: READ_ERR 0x%08h with 20-cycle reads, 0x%08h with slow memory",
                         cfg.describe(),
                         first_read_err,
                         read_err
                         ));
    if (sink.kept.size() != first_out.size())
      vtnr_tb_log::error($sformatf(
                         "config %s: %0d output pixels with 20-cycle reads, %0d with slow memory",
                         cfg.describe(),
                         first_out.size(),
                         sink.kept.size()
                         ));
    foreach (first_out[i]) begin
      if (i >= sink.kept.size()) break;
      if (sink.kept[i] !== first_out[i]) begin
        int unsigned pixels = cfg.width * cfg.height;
        vtnr_tb_log::error($sformatf(
                           "config %s: output differs between passes, frame %0d x=%0d y=%0d, 0x%04h/%0b/%0b with 20-cycle reads, 0x%04h/%0b/%0b with slow memory",
                           cfg.describe(),
                           i / pixels,
                           (i % pixels) % cfg.width,
                           (i % pixels) / cfg.width,
                           first_out[i].data,
                           first_out[i].user,
                           first_out[i].last,
                           sink.kept[i].data,
                           sink.kept[i].user,
                           sink.kept[i].last
                           ));
        break;
      end
    end
    begin
      int unsigned index = 0;
      int unsigned wrong = 0;
      foreach (cfg.slot_base[s])
      for (int unsigned w = 0; w < geom.slot_pages * 128; w++) begin
        longint unsigned addr = cfg.slot_base[s] + longint'(w) * 32;
        logic [AXI_DATA_W-1:0] word = u_mem.read_word(addr);
        if (word !== first_slots[index]) begin
          if (wrong == 0)
            vtnr_tb_log::error($sformatf(
                               "config %s: slot %0d %s at 0x%010h differs between passes, 0x%064h with 20-cycle reads, 0x%064h with slow memory",
                               cfg.describe(),
                               s,
                               slot_region(
                                   geom, longint'(w) * 32
                               ),
                               addr,
                               first_slots[index],
                               word
                               ));
          wrong++;
        end
        index++;
      end
      if (wrong > 1) vtnr_tb_log::error($sformatf("%0d slot words differ between passes", wrong));
    end
    vtnr_tb_log::info($sformatf(
                      "passes compared: %0d output pixels, %0d slot words, STATUS 0x%02h, READ_ERR 0x%08h",
                      first_out.size(),
                      first_slots.size(),
                      status[6:0],
                      read_err
                      ));
  end
  status_must_set[EV_READ_ERR] = 1'b1;
endtask

// ===========================================================================
// Speckle reduction on the phantoms
// ===========================================================================

// Echo regions of dv/scripts/make_phantoms.py (region_levels, before the offset):
// 1 is the bright disc centred at (0.35 W, 0.45 H) with radius 0.2 min(W, H),
// 2 is the dark box 0.6 W < x < 0.9 W, 0.55 H < y < 0.85 H, which is drawn
// over the disc, and 0 is the background.
function automatic int phantom_region(int x, int y, int width, int height);
  real dx = real'(x) - width * 0.35;
  real dy = real'(y) - height * 0.45;
  real radius = ((width < height) ? width : height) * 0.2;
  if (x > width * 0.6 && x < width * 0.9 && y > height * 0.55 && y < height * 0.85) return 2;
  if (dx * dx + dy * dy < radius * radius) return 1;
  return 0;
endfunction

// Reads a phantom file: two comment lines, then one hex sample per line.
function automatic bit load_phantom(string path, output int width, output int height,
                                    output int frames, output int depth,
                                    output pix_array_t images[$]);
  int    fd = $fopen(path, "r");
  string line;
  int    number = 0;
  int    samples = 0;
  int    pixels;

  images.delete();
  if (fd == 0) begin
    vtnr_tb_log::error($sformatf("cannot open %s", path));
    return 1'b0;
  end
  void'($fgets(line, fd));
  void'($fgets(line, fd));
  if ($sscanf(
          line, "// width %d height %d frames %d depth %d", width, height, frames, depth
      ) != 4) begin
    vtnr_tb_log::error($sformatf("%s: no size line", path));
    $fclose(fd);
    return 1'b0;
  end
  pixels = width * height;
  number = 2;
  while ($fgets(
      line, fd
  ) > 0) begin
    int value;
    number++;
    if ($sscanf(line, "%h", value) != 1 || samples >= frames * pixels) begin
      vtnr_tb_log::error($sformatf("%s line %0d not parsed: %s", path, number, line));
      $fclose(fd);
      return 1'b0;
    end
    if (samples % pixels == 0) begin
      pix_array_t image = new[pixels];
      images.push_back(image);
    end
    images[samples/pixels][samples%pixels] = shortint'(value);
    samples++;
  end
  $fclose(fd);
  if (samples != frames * pixels) begin
    vtnr_tb_log::error($sformatf(
                       "%s holds %0d samples, %0d expected", path, samples, frames * pixels));
    return 1'b0;
  end
  return 1'b1;
endfunction

// Mean over the frames of the spatial standard deviation in each region.
// Moving regions follow speckle_motion of make_phantoms.py, offset by f
// pixels right and f / 2 down in frame f.
function automatic void region_deviation(pix_array_t images[$], int first, int last, int width,
                                         int height, int unsigned mask, bit moving,
                                         output real deviation[3]);
  foreach (deviation[r]) deviation[r] = 0.0;
  for (int f = first; f <= last; f++) begin
    real sum[3];
    real square[3];
    int count[3];
    foreach (sum[r]) begin
      sum[r]    = 0.0;
      square[r] = 0.0;
      count[r]  = 0;
    end
    for (int y = 0; y < height; y++)
    for (int x = 0; x < width; x++) begin
      int  region = moving ? phantom_region(x - f, y - f / 2, width, height) :
                             phantom_region(x, y, width, height);
      real value = real'(images[f][y*width+x] & mask);
      sum[region] += value;
      square[region] += value * value;
      count[region]++;
    end
    foreach (sum[r]) begin
      real mean = sum[r] / count[r];
      deviation[r] += $sqrt(square[r] / count[r] - mean * mean) / (last - first + 1);
    end
  end
endfunction

task automatic test_speckle(string path, string label, bit moving);
  string       names                                      [3] = '{"background", "disc", "box"};
  pix_array_t  images                                     [$];
  int          width;
  int          height;
  int          frames;
  int          depth;
  int unsigned mask;

  reset_block(10);
  if (!load_phantom(path, width, height, frames, depth, images)) return;
  if (frames < 6 || !(depth inside {8, 10, 12, 16})) begin
    vtnr_tb_log::error($sformatf("%s: %0d frames of depth %0d cannot be judged", path, frames, depth
                       ));
    return;
  end
  mask = (depth == 16) ? 32'hFFFF : (32'h1 << depth) - 1;
  vtnr_tb_log::info($sformatf(
                    "%s: %0dx%0d, %0d frames, depth %0d", path, width, height, frames, depth));
  sink.kept.delete();
  sink.keep = 1'b1;
  scoreboard.kept.delete();
  scoreboard.keep = 1'b1;

  for (int pass = 0; pass < 2; pass++) begin
    vtnr_tb_cfg set = new();
    if (!set.randomize() with {
          size_kind == SIZE_SMALL;
          block16 == (pass == 0);
          hist_depth == 5;
          weight == 256;
          excl_mult == 48;
          cut_fraction == 128;
          penalty == vtnr_pkg::PENALTY_RESET;
        })
      vtnr_tb_log::error("register set randomization failed");
    set.width = width;
    set.height = height;
    set.depth_code = (depth == 8) ? 0 : (depth == 10) ? 1 : (depth == 12) ? 2 : 3;
    set.place_slots();
    cfg = set;
    wait_source_idle();
    commit_set(set);
    foreach (images[f]) begin
      int where;
      source.push(vtnr_scene::build(images[f], width, height, SHAPE_NORMAL, where));
    end
  end

  wait_source_idle();
  monitor.end_of_input();
  while (sink.kept.size() < 2 * frames * width * height ||
         scoreboard.kept.size() < 2 * frames) @(posedge clk);
  sink.keep = 1'b0;
  scoreboard.keep = 1'b0;

  // frames from the fifth on have four references
  for (int pass = 0; pass < 2; pass++) begin
    pix_array_t outputs         [$];
    pix_array_t expected        [$];
    real        input_deviation [3];
    real        output_deviation[3];
    real        model_deviation [3];
    real        ratio;
    real        worst = 0.0;
    real        model_worst = 0.0;
    for (int f = 0; f < frames; f++) begin
      pix_array_t image = new[width * height];
      foreach (image[i]) image[i] = sink.kept[(pass*frames+f)*width*height+i].data;
      outputs.push_back(image);
      expected.push_back(scoreboard.kept[pass*frames+f].out_pix);
    end
    region_deviation(images, 4, frames - 1, width, height, mask, moving, input_deviation);
    region_deviation(outputs, 4, frames - 1, width, height, mask, moving, output_deviation);
    region_deviation(expected, 4, frames - 1, width, height, mask, moving, model_deviation);
    foreach (input_deviation[r]) begin
      ratio = (output_deviation[r] > 0.0) ? input_deviation[r] / output_deviation[r] : 0.0;
      vtnr_tb_log::info($sformatf(
                        "block %0d, %s: deviation %.2f in, %.2f out, ratio %.3f",
                        pass == 0 ? 16 : 8,
                        names[r],
                        input_deviation[r],
                        output_deviation[r],
                        ratio
                        ));
      if (r == 0 || ratio < worst) worst = ratio;
      ratio = (model_deviation[r] > 0.0) ? input_deviation[r] / model_deviation[r] : 0.0;
      if (r == 0 || ratio < model_worst) model_worst = ratio;
    end
    vtnr_tb_log::info($sformatf(
                      "block %0d: the model's own output frames give a smallest ratio of %.3f",
                      pass == 0 ? 16 : 8,
                      model_worst
                      ));
    $display(
        "RESULT %s %.3f limit 1.6 %s (block %0d, smallest ratio of the three regions, frames 4 to %0d)",
        label, worst, vtnr_tb_log::verdict(1'b1, worst >= 1.6), pass == 0 ? 16 : 8, frames - 1);
    if (worst < 1.6)
      vtnr_tb_log::target_missed(
          $sformatf("%s: speckle reduction %.3f at block %0d below 1.6", label, worst,
                    pass == 0 ? 16 : 8));
  end
endtask

task automatic test_speckle_static();
  test_speckle("dv/tests/cases/speckle_static.hex", "speckle_static", 1'b0);
endtask

// ===========================================================================
// Dispatch
// ===========================================================================

// The tests of this file form two groups, each dispatched from a process of
// its own in tb_top.sv.
task automatic run_base_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "smoke":                         test_smoke();
    "random":                        test_random();
    "slow_write":                    test_slow_write();
    "malformed_short":               test_malformed(SHAPE_SHORT_LINE);
    "malformed_long":                test_malformed(SHAPE_LONG_LINE);
    "malformed_no_tlast":            test_malformed(SHAPE_NO_TLAST);
    "malformed_early_tuser":         test_malformed(SHAPE_EARLY_TUSER);
    "malformed_early_tuser_midline": test_malformed(SHAPE_EARLY_TUSER_MIDLINE);
    "malformed_extra_lines":         test_malformed(SHAPE_EXTRA_LINES);
    "malformed_mid_start":           test_malformed(SHAPE_MID_START);
    "odd_sizes":                     test_odd_sizes();
    "width_8mod16":                  test_width_8mod16();
    "thin_wide":                     test_thin(1'b1);
    "thin_tall":                     test_thin(1'b0);
    "equal_candidates":              test_equal_candidates();
    "sink_hold":                     test_sink_hold();
    "stall70":                       test_stall70();
    "aw_hold":                       test_write_hold(1'b0);
    "w_hold":                        test_write_hold(1'b1);
    "read_error":                    test_read_error();
    "write_error":                   test_write_error();
    "size_change":                   test_size_change();
    "flush":                         test_flush();
    "commit_overlap":                test_commit_overlap();
    "sof_first_cycle":               test_sof_first_cycle();
    "apb_first_cycle":               test_apb_first_cycle();
    "reset_midtraffic":              test_reset_midtraffic();
    "enable_midframe":               test_enable_midframe();
    default:                         known = 1'b0;
  endcase
endtask

task automatic run_block_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "registers":                     test_registers();
    "irq":                           test_irq();
    "throughput":                    test_throughput();
    "base_change":                   test_base_change();
    "timing_independence":           test_timing_independence();
    "speckle_static":                test_speckle_static();
    default:                         known = 1'b0;
  endcase
endtask
