// =============================================================================
// tb_tests_config_random.svh : random register sets, commits and flushes
// =============================================================================

// ===========================================================================
// Sequence state
// ===========================================================================

typedef enum int {
  CHANGE_NONE,
  CHANGE_FULL,
  CHANGE_SIZE,
  CHANGE_DEPTH,
  CHANGE_BLOCK,
  CHANGE_RANGE,
  CHANGE_HISTORY,
  CHANGE_FILTER,
  CHANGE_BASES,
  CHANGE_SAME,
  CHANGE_INVALID
} config_change_e;

typedef enum int {
  TIMING_EARLY,
  TIMING_MID,
  TIMING_LATE,
  TIMING_HELD,
  TIMING_TWICE
} config_timing_e;

// what the live registers hold, and the set the next frame will take
vtnr_tb_cfg  config_live;
vtnr_tb_cfg  config_next;
bit          config_enable = 1'b0;
int unsigned config_area = 0;
int unsigned config_large = 0;
int          config_block16 = 2;

// frames begun when COMMIT or FLUSH was written, -1 when not pending
int          config_commit_at = -1;
int          config_flush_at = -1;

// counts of each step taken, printed at the end
int unsigned config_count[string];

function automatic void config_note(string what);
  if (!config_count.exists(what)) config_count[what] = 0;
  config_count[what]++;
endfunction

// ===========================================================================
// Register sets
// ===========================================================================

// Sizes run from the smallest frame to odd sizes off every block grid, and
// with +large=1 to long thin frames.
function automatic void config_size(vtnr_tb_cfg set);
  int unsigned pick = $urandom_range(0, 9);
  if (!config_large && pick >= 8) pick = $urandom_range(2, 7);
  case (pick)
    0, 1: begin
      set.width  = 64;
      set.height = 64;
    end
    2: begin
      set.width  = 64;
      set.height = 65 + 2 * $urandom_range(0, 32);
    end
    3: begin
      set.width  = 65 + 2 * $urandom_range(0, 48);
      set.height = 64;
    end
    8: begin
      set.width  = config_large > 1 ? $urandom_range(1024, 4096) : $urandom_range(256, 1024);
      set.height = $urandom_range(64, 70);
    end
    9: begin
      set.width  = $urandom_range(64, 72);
      set.height = config_large > 1 ? $urandom_range(1024, 4096) : $urandom_range(256, 512);
    end
    default: begin
      set.width  = $urandom_range(64, 160);
      set.height = $urandom_range(64, 128);
    end
  endcase
endfunction

function automatic int unsigned config_weight();
  case ($urandom_range(0, 5))
    0:       return 0;
    1, 2:    return 256;
    3:       return 128;
    default: return $urandom_range(1, 255);
  endcase
endfunction

// Section 5.2 check, on the values the register fields hold
function automatic bit config_valid(vtnr_tb_cfg set);
  vtnr_tb_geom     geom;
  longint unsigned size;

  if (set.width < 64 || set.width > 4096 || set.height < 64 || set.height > 4096) return 1'b0;
  if (set.search_range < 4 || set.search_range > 16) return 1'b0;
  if (set.hist_depth < 1 || set.hist_depth > 5 || set.weight > 256) return 1'b0;
  if (set.sp_strength > 256) return 1'b0;
  geom = new(set.width, set.height, set.block16);
  size = longint'(geom.slot_pages) * 4096;
  for (int i = 0; i < NUM_SLOTS; i++) begin
    if (set.slot_base[i] + size > 64'h100_0000_0000) return 1'b0;
    for (int j = i + 1; j < NUM_SLOTS; j++)
      if (set.slot_base[i] < set.slot_base[j] + size && set.slot_base[j] < set.slot_base[i] + size)
        return 1'b0;
  end
  return 1'b1;
endfunction

// New bases in an area of their own. Areas are reused after fourteen moves,
// long after every frame written there has been checked.
function automatic void config_move(vtnr_tb_cfg set);
  config_area       = (config_area + 1) % 14;
  set.area          = config_area;
  set.area_offset   = $urandom_range(0, 255);
  foreach (set.slot_gap[i]) set.slot_gap[i] = $urandom_range(0, 3);
  set.place_slots();
endfunction

// Keeps the bases where the new size still fits them, otherwise moves them.
function automatic void config_fit_bases(vtnr_tb_cfg set);
  if ($urandom_range(0, 3) == 0 || !config_valid(set)) config_move(set);
endfunction

function automatic vtnr_tb_cfg config_first_set();
  vtnr_tb_cfg set = new();
  set.area = config_area;
  if (!set.randomize() with {size_kind == SIZE_SMALL;})
    vtnr_tb_log::error("register set randomization failed");
  config_size(set);
  set.weight = config_weight();
  if (config_block16 < 2) set.block16 = config_block16[0];
  set.place_slots();
  return set;
endfunction

// One field made invalid, or slots that overlap or reach past 2^40
function automatic void config_spoil(vtnr_tb_cfg set);
  string what;
  case ($urandom_range(0, 8))
    0: begin
      set.width = $urandom_range(0, 1) ? 63 : 4097;
      what = $sformatf("WIDTH %0d", set.width);
    end
    1: begin
      set.height = $urandom_range(0, 1) ? 63 : 4097;
      what = $sformatf("HEIGHT %0d", set.height);
    end
    2: begin
      set.search_range = $urandom_range(0, 1) ? 3 : $urandom_range(17, 31);
      what = $sformatf("RANGE %0d", set.search_range);
    end
    3: begin
      set.hist_depth = $urandom_range(0, 1) ? 0 : $urandom_range(6, 7);
      what = $sformatf("HISTORY %0d", set.hist_depth);
    end
    4: begin
      set.weight = $urandom_range(257, 511);
      what = $sformatf("WEIGHT %0d", set.weight);
    end
    8: begin
      set.sp_strength = $urandom_range(257, 511);
      what = $sformatf("STRENGTH %0d", set.sp_strength);
    end
    5: begin
      int slot = $urandom_range(0, NUM_SLOTS - 1);
      set.slot_base[slot] = 64'hFF_FFFF_F000;
      what = $sformatf("slot %0d past 2^40", slot);
    end
    default: begin
      int first = $urandom_range(0, 2);
      int second = $urandom_range(3, NUM_SLOTS - 1);
      set.make_overlap(first, second);
      what = $sformatf("slot %0d overlapping slot %0d", second, first);
    end
  endcase
  vtnr_tb_log::info({"register set spoilt by ", what});
endfunction

function automatic vtnr_tb_cfg config_change(vtnr_tb_cfg from, config_change_e change);
  vtnr_tb_cfg set = from.copy();
  case (change)
    CHANGE_FULL: begin
      vtnr_tb_cfg drawn = config_first_set();
      set = drawn;
      set.slot_base = from.slot_base;
      config_fit_bases(set);
    end
    CHANGE_SIZE: begin
      config_size(set);
      config_fit_bases(set);
    end
    CHANGE_DEPTH: set.depth_code = (from.depth_code + $urandom_range(1, 3)) % 4;
    CHANGE_BLOCK: begin
      if (config_block16 == 2) set.block16 = !from.block16;
      config_fit_bases(set);
    end
    CHANGE_RANGE: set.search_range = $urandom_range(4, 16);
    CHANGE_HISTORY: begin
      set.hist_depth = (from.hist_depth + $urandom_range(0, 3)) % 5 + 1;
    end
    CHANGE_FILTER: begin
      set.excl_mult    = $urandom_range(0, 3) == 0 ? 48 : $urandom_range(0, 255);
      set.cut_fraction = $urandom_range(0, 3) == 0 ? 128 : $urandom_range(0, 255);
      set.penalty      = $urandom_range(0, 2) == 0 ? 0 : $urandom_range(0, 255);
      set.weight       = config_weight();
      set.draw_spatial();
    end
    CHANGE_BASES: config_move(set);
    CHANGE_INVALID: config_spoil(set);
    default: ;
  endcase
  return set;
endfunction

// ===========================================================================
// Register writes
// ===========================================================================

// A request written earlier is taken by the start of frame just accepted.
function automatic void config_frame_begun();
  if (config_commit_at >= 0 && int'(monitor.frames_begun) > config_commit_at) config_commit_at = -1;
  if (config_flush_at >= 0 && int'(monitor.frames_begun) > config_flush_at) config_flush_at = -1;
endfunction

task automatic config_ctrl(bit commit, bit flush);
  logic [31:0] data = config_enable ? CTRL_ENABLE : 32'h0;
  config_frame_begun();
  if (commit) begin
    data |= CTRL_COMMIT;
    if (config_commit_at < 0) config_commit_at = int'(monitor.frames_begun);
  end
  if (flush) begin
    data |= CTRL_FLUSH;
    if (config_flush_at < 0) config_flush_at = int'(monitor.frames_begun);
  end
  apb.write(REG_CTRL, data);
endtask

// Writes the live registers that differ from what they hold, in random
// order. Some writes carry only the strobes of the bytes that change.
task automatic config_write_set(vtnr_tb_cfg set, bit every = 1'b0);
  logic [11:0] address [$];
  logic [31:0] value   [$];
  logic [31:0] held    [$];
  int unsigned order   [$];

  address.push_back(REG_SIZE);
  value.push_back(set.size_word());
  held.push_back(config_live.size_word());
  address.push_back(REG_FORMAT);
  value.push_back(set.format_word());
  held.push_back(config_live.format_word());
  address.push_back(REG_FILTER);
  value.push_back(set.filter_word());
  held.push_back(config_live.filter_word());
  address.push_back(REG_BLEND);
  value.push_back(set.blend_word());
  held.push_back(config_live.blend_word());
  address.push_back(REG_SPATIAL);
  value.push_back(set.spatial_word());
  held.push_back(config_live.spatial_word());
  address.push_back(REG_SPATIAL_EDGE);
  value.push_back(set.spatial_edge_word());
  held.push_back(config_live.spatial_edge_word());
  for (int i = 0; i < NUM_SLOTS; i++) begin
    address.push_back(REG_SLOT_BASE + 12'(8 * i));
    value.push_back({set.slot_base[i][31:12], 12'h0});
    held.push_back({config_live.slot_base[i][31:12], 12'h0});
    address.push_back(REG_SLOT_BASE + 12'(8 * i + 4));
    value.push_back({24'h0, set.slot_base[i][39:32]});
    held.push_back({24'h0, config_live.slot_base[i][39:32]});
  end

  foreach (address[i]) order.push_back(i);
  order.shuffle();
  foreach (order[n]) begin
    int unsigned i = order[n];
    logic [3:0] strobe = 4'hF;
    if (!every && value[i] == held[i]) continue;
    if ($urandom_range(0, 2) == 0)
      for (int b = 0; b < 4; b++) strobe[b] = value[i][8*b+:8] != held[i][8*b+:8];
    if (every) strobe = 4'hF;
    apb.write(address[i], value[i], strobe);
  end
  config_live = set.copy();
endtask

// Between frames or in mid-frame, where no start of frame is being taken
task automatic config_check_state(string where);
  bit commit = config_commit_at >= 0 && config_commit_at == int'(monitor.frames_begun);
  bit flush = config_flush_at >= 0 && config_flush_at == int'(monitor.frames_begun);
  apb.check(REG_STATE, {16'(monitor.frames_begun), 13'h0, flush, commit, 1'b1}, 32'hFFFF_0007,
            {"STATE ", where});
  apb.check(REG_CTRL, {29'h0, flush, commit, config_enable}, 32'h7, {"CTRL ", where});
endtask


// ===========================================================================
// Scenes
// ===========================================================================

function automatic vtnr_scene config_scene(vtnr_tb_cfg set);
  int unsigned pick = $urandom_range(0, 9);

  if (pick < 8) begin
    vtnr_motion_scene moving = new(set.width, set.height, set.depth_bits());
    int               steps_x                                              [$];
    int               steps_y                                              [$];
    int               reach = 4 * int'(set.search_range);
    int               count = $urandom_range(1, 5);

    for (int i = 0; i < count; i++) begin
      int limit = $urandom_range(0, 4) == 0 ? reach + 8 : (reach < 12 ? reach : 12);
      steps_x.push_back($urandom_range(0, 2 * limit) - limit);
      steps_y.push_back($urandom_range(0, 2 * limit) - limit);
    end
    moving.set_steps(steps_x, steps_y);
    moving.speckle_percent = $urandom_range(0, 1) ? 0 : $urandom_range(5, 50);
    case (pick % 3)
      1: moving.motion = MOTION_OPPOSITE;
      2: begin
        moving.motion     = MOTION_ROTATION;
        moving.angle_step = real'($urandom_range(5, 40)) / 1000.0;
      end
      default: ;
    endcase
    vtnr_tb_log::info($sformatf("scene %s %0dx%0d, steps x %p, y %p, speckle %0d%%",
                                moving.motion.name(), set.width, set.height, steps_x, steps_y,
                                moving.speckle_percent));
    config_note({"scene ", moving.motion.name()});
    return moving;
  end else begin
    scene_e kind = scene_e'($urandom_range(0, 3));
    vtnr_scene plain = new(set.width, set.height, set.depth_bits(), kind);
    vtnr_tb_log::info($sformatf("scene %s %0dx%0d", kind.name(), set.width, set.height));
    config_note({"scene ", kind.name()});
    return plain;
  end
endfunction

// ===========================================================================
// Statistics in mid-run
// ===========================================================================

// The window holds frame t from the first output pixel of frame t+1 until
// the last input pixel of frame t+1 is accepted. Words read wholly between
// those two events are compared with frame t, and a read that may have met
// the next swap is dropped. The source must hold only the current frame.
task automatic config_stats_in_frame();
  int unsigned     begun = monitor.frames_begun;
  vtnr_model_frame frame;
  logic     [31:0] data  [72];
  int unsigned     wrong = 0;

  while (sink.frames_started < begun && source.queued() > 0) @(posedge clk);
  frame = scoreboard.last_compared;
  if (source.queued() == 0 || frame == null || frame.frame_num + 2 != begun) begin
    config_note("statistics in mid-run not reached");
    return;
  end
  foreach (data[i]) apb.read(REG_STATS + 12'(4 * i), data[i]);
  if (source.queued() == 0 || monitor.frames_begun != begun) begin
    config_note("statistics in mid-run not reached");
    return;
  end

  foreach (data[i]) begin
    if (data[i] !== frame.stats[i]) begin
      if (wrong == 0)
        vtnr_tb_log::error($sformatf(
                           "STATS word %0d read during frame %0d: expected 0x%08h (frame %0d) got 0x%08h",
                           i,
                           begun - 1,
                           frame.stats[i],
                           frame.frame_num,
                           data[i]
                           ));
      wrong++;
    end
  end
  if (wrong > 1) vtnr_tb_log::error($sformatf("%0d STATS words wrong", wrong));
  config_note("statistics in mid-run compared");
endtask

// ===========================================================================
// Checkpoint
// ===========================================================================

// Drains the block, then compares the statistics window, STATUS, STATE and
// the interrupt with the frames so far and clears STATUS.
task automatic config_checkpoint();
  logic [31:0] status;
  bit   [ 6:0] required;
  bit   [ 6:0] allowed;

  wait_source_idle();
  while (scoreboard.pending()) @(posedge clk);
  wait_quiet();
  config_frame_begun();
  if (scoreboard.last_compared != null) check_stats(scoreboard.last_compared);

  apb.read(REG_STATUS, status);
  required = scoreboard.events_seen;
  allowed  = required | scoreboard.events_optional;
  if ((status[6:0] & required) !== required || (status[6:0] & ~allowed) != 0)
    vtnr_tb_log::error($sformatf(
                       "STATUS 0x%02h after frame %0d, expected 0x%02h, optional 0x%02h",
                       status[6:0],
                       monitor.frames_begun - 1,
                       required,
                       scoreboard.events_optional
                       ));
  check_irq("checkpoint");
  config_check_state("at a checkpoint");
  apb.write(REG_STATUS, 32'h7F);
  scoreboard.clear_events();
  apb.write(REG_IRQ_ENABLE, 32'($urandom_range(0, 127)));
  config_note("checkpoint");
endtask

// ===========================================================================
// Test
// ===========================================================================

// Frames run back to back while the register set changes between them. A
// change is written early in the frame before (COMMIT ahead of the live
// registers), in mid-frame, between frames, while the next start of frame
// waits with ENABLE low, or twice with the second set winning. Writes are
// made only where no start of frame is being taken, because the cycle in
// which the block samples the live set is not visible at the ports.
task automatic test_config_random();
  int unsigned frames;
  int unsigned changes = 60;
  int unsigned drains = 20;
  int unsigned beats;
  int unsigned refused = 0;
  vtnr_tb_cfg  committed;

  void'($value$plusargs("large=%d", config_large));
  void'($value$plusargs("block16=%d", config_block16));
  void'($value$plusargs("changes=%d", changes));
  void'($value$plusargs("drain=%d", drains));
  frames = frames_override != 0 ? frames_override : 16;

  reset_block($urandom_range(2, 20));
  random_memory();
  source.gap_percent = $urandom_range(0, 2) == 0 ? 0 : $urandom_range(5, 50);
  sink.ready_percent = $urandom_range(0, 2) == 0 ? 100 : $urandom_range(40, 95);
  vtnr_tb_log::info($sformatf("%0d frames, changes %0d%%, drains %0d%%, source gaps %0d%%, sink ready %0d%%",
                              frames, changes, drains, source.gap_percent, sink.ready_percent));

  // reset values of the live set
  config_live                 = new();
  config_live.width           = 64;
  config_live.height          = 64;
  config_live.depth_code      = 0;
  config_live.block16         = 1'b1;
  config_live.search_range    = 16;
  config_live.hist_depth      = 5;
  config_live.excl_mult       = 48;
  config_live.cut_fraction    = 128;
  config_live.penalty         = vtnr_pkg::PENALTY_RESET;
  config_live.weight          = 256;
  config_live.sp_enable       = 1'b0;
  config_live.sp_strength     = 256;
  config_live.sp_threshold    = 32;
  config_live.sp_gain         = 64;
  foreach (config_live.slot_base[i]) config_live.slot_base[i] = 0;
  config_enable    = 1'b0;
  config_commit_at = -1;
  config_flush_at  = -1;

  committed = config_first_set();
  cfg       = committed;
  apb.write(REG_IRQ_ENABLE, 32'($urandom_range(0, 127)));
  config_write_set(committed, 1'b1);
  config_enable = 1'b1;
  config_ctrl(1'b1, 1'b0);
  vtnr_tb_log::info($sformatf("commit %s", committed.describe()));
  scene = config_scene(committed);
  beats = send_frame(scene);

  for (int unsigned f = 1; f < frames; f++) begin
    config_change_e change = CHANGE_NONE;
    config_timing_e timing = config_timing_e'($urandom_range(0, 4));
    bit             flush = $urandom_range(0, 7) == 0;
    bit             pushed = 1'b0;
    bit             taken;
    vtnr_tb_cfg     next;
    vtnr_tb_cfg     decoy;
    vtnr_scene      next_scene = scene;

    if ($urandom_range(0, 99) < changes) begin
      case ($urandom_range(0, 19))
        0, 1, 2: change = CHANGE_FULL;
        3, 4, 5: change = CHANGE_SIZE;
        6, 7:    change = CHANGE_DEPTH;
        8, 9:    change = CHANGE_BLOCK;
        10:      change = CHANGE_RANGE;
        11, 12:  change = CHANGE_HISTORY;
        13, 14:  change = CHANGE_FILTER;
        15:      change = CHANGE_BASES;
        16:      change = CHANGE_SAME;
        default: change = CHANGE_INVALID;
      endcase
    end
    if (change == CHANGE_NONE && !flush && $urandom_range(0, 3) != 0) timing = TIMING_MID;

    // the set the next frame takes
    if (change != CHANGE_NONE) begin
      next  = config_change(committed, change);
      taken = config_valid(next);
      if (change == CHANGE_INVALID && taken)
        vtnr_tb_log::error("the spoilt register set passes the commit check");
      if (!taken) refused++;
      if (taken) begin
        if (next.width != committed.width || next.height != committed.height ||
            next.depth_code != committed.depth_code || $urandom_range(0, 5) == 0)
          next_scene = config_scene(next);
        committed = next.copy();
      end
      config_note({"change ", change.name(), " ", timing.name()});
      begin
        string outcome = "taken";
        string extra = "";
        if (!taken) outcome = "refused";
        if (flush) extra = " with FLUSH";
        vtnr_tb_log::info($sformatf("frame %0d: %s set %s written %s%s, %s", monitor.frames_begun,
                                    change.name(), next.describe(), timing.name(), extra,
                                    outcome));
      end
    end else begin
      if (flush) config_note({"flush ", timing.name()});
      if (timing == TIMING_HELD) config_note("enable off and on");
      if ($urandom_range(0, 7) == 0) next_scene = config_scene(committed);
    end

    case (timing)
      // COMMIT ahead of the live registers, just after the frame has begun
      TIMING_EARLY: begin
        wait_queued_below(beats - 1);
        config_frame_begun();
        if (change != CHANGE_NONE || flush) config_ctrl(change != CHANGE_NONE, flush);
        if (change != CHANGE_NONE) config_write_set(next);
        config_check_state("early in a frame");
      end

      TIMING_MID: begin
        wait_queued_below(beats / 2);
        config_frame_begun();
        if (change != CHANGE_NONE) config_write_set(next);
        if (change != CHANGE_NONE || flush) config_ctrl(change != CHANGE_NONE, flush);
        if ($urandom_range(0, 3) == 0) begin
          logic [31:0] data;
          apb.read(REG_STATS + 12'(4 * $urandom_range(0, 255)), data);
          apb.read(REG_STATUS, data);
        end
        if ($urandom_range(0, 5) == 0) begin
          // ENABLE cleared and set again inside one frame has no effect
          config_enable = 1'b0;
          config_ctrl(1'b0, 1'b0);
          config_enable = 1'b1;
          config_ctrl(1'b0, 1'b0);
        end
        config_check_state("in mid-frame");
        config_stats_in_frame();
      end

      // between frames, with nothing presented at the input
      TIMING_LATE: begin
        wait_source_idle();
        repeat ($urandom_range(0, 3000)) @(posedge clk);
        config_frame_begun();
        if (change != CHANGE_NONE) config_write_set(next);
        if (change != CHANGE_NONE || flush) config_ctrl(change != CHANGE_NONE, flush);
        config_check_state("between frames");
      end

      // ENABLE low in mid-frame, so the next start of frame waits at step 1
      TIMING_HELD: begin
        int unsigned begun;
        int unsigned next_beats;
        wait_queued_below(beats / 2);
        config_frame_begun();
        config_enable = 1'b0;
        config_ctrl(1'b0, 1'b0);
        begun      = monitor.frames_begun;
        scene      = next_scene;
        next_beats = send_frame(scene);
        pushed     = 1'b1;
        while (source.queued() > next_beats || !source.presenting()) @(posedge clk);
        repeat ($urandom_range(50, 2000)) @(posedge clk);
        if (monitor.frames_begun != begun)
          vtnr_tb_log::error("a frame started while ENABLE was low");
        config_check_state("while a start of frame waits for ENABLE");
        if (change != CHANGE_NONE) config_write_set(next);
        config_enable = 1'b1;
        if ($urandom_range(0, 1)) begin
          config_ctrl(change != CHANGE_NONE, flush);
        end else begin
          config_enable = 1'b0;
          if (change != CHANGE_NONE || flush) config_ctrl(change != CHANGE_NONE, flush);
          repeat ($urandom_range(0, 200)) @(posedge clk);
          config_enable = 1'b1;
          config_ctrl(1'b0, 1'b0);
        end
        beats = next_beats;
      end

      // a decoy set committed in mid-frame, then the real one between frames
      default: begin
        wait_queued_below(beats / 2);
        config_frame_begun();
        decoy = config_change(config_live, config_change_e'($urandom_range(1, 10)));
        config_write_set(decoy);
        config_ctrl(1'b1, 1'b0);
        wait_source_idle();
        config_frame_begun();
        if (change != CHANGE_NONE) config_write_set(next);
        else config_write_set(committed);
        if (flush) config_ctrl(1'b0, flush);
        config_check_state("after a second set");
      end
    endcase

    if ($urandom_range(0, 99) < drains) begin
      if (pushed) config_checkpoint();
      else begin
        wait_source_idle();
        config_checkpoint();
      end
      if ($urandom_range(0, 3) == 0) begin
        source.gap_percent = $urandom_range(0, 2) == 0 ? 0 : $urandom_range(5, 50);
        sink.ready_percent = $urandom_range(0, 2) == 0 ? 100 : $urandom_range(40, 95);
        vtnr_tb_log::info($sformatf("source gaps %0d%%, sink ready %0d%%", source.gap_percent,
                                    sink.ready_percent));
      end
    end

    if (!pushed) begin
      scene = next_scene;
      beats = send_frame(scene);
    end
    cfg = committed;
  end

  config_checkpoint();
  foreach (config_count[what]) vtnr_tb_log::info($sformatf("%0d x %s", config_count[what], what));
  vtnr_tb_log::info($sformatf("%0d commits refused", refused));
endtask

// ===========================================================================
// Dispatch
// ===========================================================================

task automatic run_config_random_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "config_random": test_config_random();
    default:         known = 1'b0;
  endcase
endtask
