// =============================================================================
// tb_tests_motion_random.svh : random motion runs with memory errors
// =============================================================================

int unsigned motion_read_errors = 0;
int unsigned motion_write_errors = 0;

// ===========================================================================
// Register set and scene
// ===========================================================================

// Small random set. A block size, RANGE, HISTORY or frame size given by
// plusarg replaces the drawn one.
function automatic vtnr_tb_cfg motion_random_set(int unsigned area, int unsigned block16,
                                                 int unsigned range, int unsigned history,
                                                 int unsigned width, int unsigned height,
                                                 int unsigned small_frames);
  vtnr_tb_cfg set = new();
  set.area = area;
  if (!set.randomize() with {size_kind == SIZE_SMALL;})
    vtnr_tb_log::error("register set randomization failed");
  if (block16 < 2) set.block16 = block16[0];
  if (range != 0) set.search_range = range;
  if (history != 0) set.hist_depth = history;
  if (width != 0) set.width = width;
  else if (small_frames) set.width = $urandom_range(64, 100);
  if (height != 0) set.height = height;
  else if (small_frames) set.height = $urandom_range(64, 90);
  set.place_slots();
  return set;
endfunction

// One step in four may reach past the search range.
function automatic vtnr_motion_scene motion_random_scene(vtnr_tb_cfg set);
  vtnr_motion_scene moving = new(set.width, set.height, set.depth_bits());
  int               steps_x                                                 [$];
  int               steps_y                                                 [$];
  int               reach = 4 * int'(set.search_range);
  int               count = $urandom_range(2, 6);

  for (int i = 0; i < count; i++) begin
    int far = $urandom_range(0, 3) == 0;
    int limit = far ? reach + 8 : (reach < 12 ? reach : 12);
    steps_x.push_back($urandom_range(0, 2 * limit) - limit);
    steps_y.push_back($urandom_range(0, 2 * limit) - limit);
  end
  moving.set_steps(steps_x, steps_y);
  moving.speckle_percent = $urandom_range(0, 40);
  case ($urandom_range(0, 5))
    0: moving.motion = MOTION_OPPOSITE;
    1: begin
      moving.motion     = MOTION_ROTATION;
      moving.angle_step = 0.02;
    end
    default: ;
  endcase
  vtnr_tb_log::info($sformatf("scene %s, steps x %p, y %p, speckle %0d%%", moving.motion.name(),
                              steps_x, steps_y, moving.speckle_percent));
  return moving;
endfunction

// ===========================================================================
// Memory errors
// ===========================================================================

// Adds failing ranges in random slots of the set: 16 strip lines of the
// frame region, one beat of a decimated line or one beat of field entries.
// Ranges are only added, never removed, so that the block and the model see
// the same failures whatever the timing of the reads.
function automatic void motion_random_errors(vtnr_tb_cfg set);
  vtnr_tb_geom geom = new(set.width, set.height, set.block16);

  for (int i = 0; i < int'(motion_read_errors + motion_write_errors); i++) begin
    bit                    is_write = i >= int'(motion_read_errors);
    int                    slot = $urandom_range(0, NUM_SLOTS - 1);
    int                    region = $urandom_range(0, 3);
    longint unsigned       low;
    longint unsigned       high;
    logic            [1:0] resp = $urandom_range(0, 1) ? 2'b11 : 2'b10;

    if (region <= 1) begin
      strip_range(set, slot, $urandom_range(0, geom.strips - 1),
                  $urandom_range(0, geom.height_pad - 16), low, high);
    end else if (region == 2) begin
      low  = set.slot_base[slot] + longint'(geom.frame_pages) * 4096 +
          longint'($urandom_range(0, geom.dec_height - 1)) * geom.dec_stride * 32;
      high = low + 32;
    end else begin
      low  = set.slot_base[slot] + longint'(geom.frame_pages + geom.dec_pages) * 4096 +
          longint'($urandom_range(0, geom.blocks_x * geom.blocks_y - 1)) * 16;
      low  = low & ~longint'(31);
      high = low + 32;
    end
    u_mem.add_error_range(is_write, low, high, resp);
    if (is_write) model.add_write_error(low, high, int'(resp));
    else model.add_read_error(low, high, int'(resp));
    vtnr_tb_log::info($sformatf("%s of slot %0d region %0d [0x%010h, 0x%010h) answer %0d",
                                is_write ? "writes" : "reads", slot, region, low, high, resp));
  end
endfunction

// ===========================================================================
// Test
// ===========================================================================

// Moving content on a random small set, with failing ranges, new scene
// content, and in some frames a commit or FLUSH in mid-frame: a new size on
// the same or new bases, new filter settings, a new HISTORY or the other
// block size.
task automatic test_motion_random();
  int unsigned      block16 = 2;
  int unsigned      range = 0;
  int unsigned      history = 0;
  int unsigned      width = 0;
  int unsigned      height = 0;
  int unsigned      small_frames = 1;
  int unsigned      actions = 1;
  int unsigned      cuts = 1;
  int unsigned      frames;
  int unsigned      area = 0;
  vtnr_motion_scene moving;

  void'($value$plusargs("block16=%d", block16));
  void'($value$plusargs("range=%d", range));
  void'($value$plusargs("hist=%d", history));
  void'($value$plusargs("width=%d", width));
  void'($value$plusargs("height=%d", height));
  void'($value$plusargs("small=%d", small_frames));
  void'($value$plusargs("actions=%d", actions));
  void'($value$plusargs("cut=%d", cuts));
  void'($value$plusargs("rderr=%d", motion_read_errors));
  void'($value$plusargs("wrerr=%d", motion_write_errors));

  reset_block($urandom_range(2, 20));
  cfg    = motion_random_set(area, block16, range, history, width, height, small_frames);
  moving = motion_random_scene(cfg);
  random_memory();
  source.gap_percent = $urandom_range(0, 3) == 0 ? $urandom_range(0, 40) : 0;
  sink.ready_percent = $urandom_range(0, 2) == 0 ? $urandom_range(50, 100) : 100;
  apb.write(REG_IRQ_ENABLE, 32'($urandom_range(0, 127)));
  commit_set(cfg);
  motion_random_errors(cfg);
  frames = frames_override != 0 ? frames_override : 10;
  vtnr_tb_log::info($sformatf("%0d frames, source gaps %0d%%, sink ready %0d%%", frames,
                              source.gap_percent, sink.ready_percent));

  for (int unsigned f = 0; f < frames; f++) begin
    int unsigned beats = send_frame(moving);
    if (f == 0 || f + 1 == frames) continue;
    if (cuts && $urandom_range(0, 5) == 0) begin
      moving = motion_random_scene(cfg);
      vtnr_tb_log::info("new scene content");
      continue;
    end
    if (!actions || $urandom_range(0, 3) != 0) continue;

    wait_queued_below(beats / 2);
    case ($urandom_range(0, 4))
      0: begin
        vtnr_tb_cfg next = motion_random_set(cfg.area, block16, range, history, 0, 0, 1);
        bit         moved = $urandom_range(0, 1);
        if (moved) begin
          area++;
          next.area = area;
          next.place_slots();
        end else begin
          // a smaller frame fits the slots of the larger one
          next.slot_base = cfg.slot_base;
          next.block16   = cfg.block16;
          next.width     = next.width < cfg.width ? next.width : cfg.width;
          next.height    = next.height < cfg.height ? next.height : cfg.height;
        end
        cfg    = next;
        moving = motion_random_scene(cfg);
        commit_set(cfg);
        if (moved) motion_random_errors(cfg);
      end
      1: begin
        apb.write(REG_CTRL, CTRL_ENABLE | CTRL_FLUSH);
        vtnr_tb_log::info("flush requested");
      end
      2: begin
        cfg.weight    = $urandom_range(0, 256);
        cfg.excl_mult = $urandom_range(0, 255);
        cfg.penalty   = $urandom_range(0, 255);
        commit_set(cfg);
      end
      3: begin
        cfg.hist_depth = $urandom_range(1, 5);
        commit_set(cfg);
      end
      default: begin
        // the slots are laid out anew, because the field grows at 8x8
        area++;
        cfg.block16 = !cfg.block16;
        cfg.area    = area;
        cfg.place_slots();
        commit_set(cfg);
        motion_random_errors(cfg);
      end
    endcase
  end
endtask

// ===========================================================================
// Motion at the edge of every range
// ===========================================================================

// Every RANGE from 4 to 16 on a random small set, with steps from a pixel
// and a half inside the range to half a pixel past it. Coarse winners then
// sit at the edge of the coarse search and fine-search centres are clamped.
// One component in four is drawn small instead.
task automatic test_motion_edge();
  int unsigned block16 = 2;

  void'($value$plusargs("block16=%d", block16));
  reset_block($urandom_range(2, 20));
  random_memory();
  for (int range = 4; range <= 16; range++) begin
    vtnr_tb_cfg       set;
    vtnr_motion_scene moving;
    int               steps_x[$];
    int               steps_y[$];
    int unsigned      beats;

    set = motion_random_set(range % 8, block16 < 2 ? block16 : range % 2, range, 0, 0, 0, 1);
    moving = new(set.width, set.height, set.depth_bits());
    for (int i = 0; i < 3; i++) begin
      int edge_x = 4 * range + $urandom_range(0, 8) - 6;
      int edge_y = 4 * range + $urandom_range(0, 8) - 6;
      if ($urandom_range(0, 3) == 0) edge_x = $urandom_range(0, 8);
      else if ($urandom_range(0, 3) == 0) edge_y = $urandom_range(0, 8);
      steps_x.push_back($urandom_range(0, 1) ? edge_x : -edge_x);
      steps_y.push_back($urandom_range(0, 1) ? edge_y : -edge_y);
    end
    moving.set_steps(steps_x, steps_y);
    moving.speckle_percent = $urandom_range(0, 20);
    vtnr_tb_log::info($sformatf("RANGE %0d, %0dx%0d, block %0d, steps x %p, y %p", range,
                                set.width, set.height, set.block(), steps_x, steps_y));
    commit_set(set);
    cfg = set;
    for (int f = 0; f < 4; f++) beats = send_frame(moving);
    wait_queued_below(beats / 2);
  end
endtask

// ===========================================================================
// Dispatch
// ===========================================================================

task automatic run_motion_random_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "motion_random": test_motion_random();
    "motion_edge":   test_motion_edge();
    default:         known = 1'b0;
  endcase
endtask
