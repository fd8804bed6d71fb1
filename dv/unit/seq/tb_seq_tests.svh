// =============================================================================
// tb_seq_tests.svh : test settings and frame plans
// =============================================================================

// =============================================================================
// Sizes and slot placement
// =============================================================================

int sizes_w[$];
int sizes_h[$];
longint unsigned slot_stride;  // pages between slot bases, fits every size used

function automatic void set_sizes(int widths[$], int heights[$]);
  cfg_t            cfg;
  longint unsigned pages;
  sizes_w     = widths;
  sizes_h     = heights;
  slot_stride = 0;
  cfg         = reset_cfg();
  foreach (widths[i]) begin
    foreach (heights[j]) begin
      cfg.width   = DIM_W'(widths[i]);
      cfg.height  = DIM_W'(heights[j]);
      cfg.block16 = 1'b0;
      pages       = layout_of(cfg).slot_pages;
      if (pages > slot_stride) slot_stride = pages;
    end
  end
endfunction

// Slots go in a random order at a random page, with random gaps between them.
function automatic void place_slots(ref cfg_t cfg, input longint unsigned stride);
  int              order [NUM_SLOTS];
  longint unsigned start;
  longint unsigned span;
  longint unsigned next;
  for (int s = 0; s < NUM_SLOTS; s++) order[s] = s;
  order.shuffle();
  span  = NUM_SLOTS * (stride + 3);
  start = {$urandom, $urandom} % ((64'd1 << PAGE_W) - span);
  next  = start;
  for (int i = 0; i < NUM_SLOTS; i++) begin
    cfg.slot_base[order[i]] = PAGE_W'(next);
    next += stride + longint'(urange(0, 2));
  end
endfunction

function automatic cfg_t random_cfg(cfg_t base, bit new_size, bit new_base);
  cfg_t cfg;
  cfg = base;
  if (new_size) begin
    cfg.width   = DIM_W'(sizes_w[urange(0, sizes_w.size()-1)]);
    cfg.height  = DIM_W'(sizes_h[urange(0, sizes_h.size()-1)]);
    cfg.depth   = depth_e'(urange(0, 3));
    cfg.block16 = chance(50);
  end
  cfg.search_range = RANGE_W'(urange(4, 16));
  cfg.hist_depth   = chance(60) ? 3'd5 : 3'(urange(1, 5));
  cfg.excl_mult    = 8'($urandom);
  cfg.cut_fraction = 8'($urandom);
  cfg.penalty      = 8'($urandom);
  cfg.weight       = 9'(urange(0, 256));
  if (new_base) place_slots(cfg, slot_stride);
  return cfg;
endfunction

// a set that breaks exactly one rule of the commit check
function automatic cfg_t bad_cfg(cfg_t base);
  cfg_t            cfg;
  longint unsigned pages;
  int              victim;
  int              other;
  cfg    = base;
  pages  = layout_of(cfg).slot_pages;
  victim = urange(0, NUM_SLOTS - 1);
  other  = (victim + urange(1, NUM_SLOTS - 1)) % NUM_SLOTS;
  case (urange(
      0, 10
  ))
    0: cfg.width = DIM_W'(urange(0, 63));
    1: cfg.width = DIM_W'(urange(4097, 8191));
    2: cfg.height = DIM_W'(urange(0, 63));
    3: cfg.height = DIM_W'(urange(4097, 8191));
    4: cfg.search_range = RANGE_W'(urange(0, 3));
    5: cfg.search_range = RANGE_W'(urange(17, 31));
    6: cfg.hist_depth = 3'd0;
    7: cfg.hist_depth = 3'(urange(6, 7));
    8: cfg.weight = 9'(urange(257, 511));
    9: cfg.slot_base[other] = cfg.slot_base[victim] + PAGE_W'(urange(0, int'(pages) - 1));
    default: cfg.slot_base[victim] = PAGE_W'((64'd1 << PAGE_W) - pages + longint'(urange(1, 64)));
  endcase
  return cfg;
endfunction

function automatic plan_t plan_plain();
  plan_t plan;
  plan                     = '{cfg: '0, default: 0};
  plan.gap                 = urange(knobs.gap_min, knobs.gap_max);
  plan.write_err_row       = -1;
  plan.write_err_requester = 0;
  plan.reset_row           = -1;
  return plan;
endfunction

function automatic plan_t plan_commit(cfg_t cfg);
  plan_t plan;
  string why;
  plan           = plan_plain();
  plan.write_cfg = 1'b1;
  plan.cfg       = cfg;
  plan.commit    = 1'b1;
  if (commit_passes(cfg, why)) good_cfg = cfg;
  return plan;
endfunction

// a frame drawn from the knobs
function automatic plan_t plan_random();
  plan_t plan;
  plan = plan_plain();
  if (chance(knobs.commit_pct)) begin
    if (chance(knobs.bad_commit_pct)) begin
      plan.write_cfg = 1'b1;
      plan.cfg       = bad_cfg(good_cfg);
      plan.commit    = 1'b1;
    end else
      plan = plan_commit(
          random_cfg(good_cfg, chance(knobs.size_change_pct), chance(knobs.base_change_pct))
      );
    plan.gap = urange(knobs.gap_min, knobs.gap_max);
  end
  plan.flush       = chance(knobs.flush_pct);
  plan.malformed   = chance(knobs.malformed_pct);
  plan.extra_lines = chance(knobs.extra_pct);
  plan.cut         = chance(knobs.cut_pct);
  if (chance(knobs.write_err_pct)) plan.write_err_row = -2;
  if (chance(knobs.reset_pct)) plan.reset_row = -2;
  return plan;
endfunction

// =============================================================================
// Settings
// =============================================================================

function automatic void knobs_default();
  knobs.frames          = 12;
  knobs.gap_min         = 0;
  knobs.gap_max         = 6;
  knobs.row_gap_min     = 0;
  knobs.row_gap_max     = 8;
  knobs.row_limit       = 4;
  knobs.lb_lines        = LB_LINES;
  knobs.desc_ready_pct  = 80;
  knobs.desc_stall_pct  = 1;
  knobs.desc_stall_min  = 10;
  knobs.desc_stall_max  = 80;
  knobs.bsum_valid_pct  = 80;
  knobs.decision_min    = 1;
  knobs.decision_max    = 20;
  knobs.filter_min      = 2;
  knobs.filter_max      = 40;
  knobs.emit_min        = 2;
  knobs.emit_max        = 60;
  knobs.release_min     = 2;
  knobs.release_max     = 40;
  knobs.ack_min         = 4;
  knobs.ack_max         = 80;
  knobs.read_pct        = 20;
  knobs.read_limit      = MAX_RD_OUTSTANDING;
  knobs.read_min        = 4;
  knobs.read_max        = 120;
  knobs.long_read_pct   = 0;
  knobs.long_read_len   = 3000;
  knobs.write_err_pct   = 0;
  knobs.read_err_pct    = 0;
  knobs.late_err_pct    = 0;
  knobs.commit_pct      = 0;
  knobs.bad_commit_pct  = 0;
  knobs.size_change_pct = 50;
  knobs.base_change_pct = 15;
  knobs.flush_pct       = 0;
  knobs.malformed_pct   = 0;
  knobs.extra_pct       = 0;
  knobs.cut_pct         = 0;
  knobs.churn_pct       = 0;
  knobs.reset_pct       = 0;
  knobs.reset_any_pct   = 0;
endfunction

function automatic cfg_t first_cfg(int width, int height, bit block16, int hist);
  cfg_t cfg;
  cfg            = reset_cfg();
  cfg.width      = DIM_W'(width);
  cfg.height     = DIM_W'(height);
  cfg.block16    = block16;
  cfg.hist_depth = 3'(hist);
  if (layout_of(cfg).slot_pages > slot_stride) place_slots(cfg, layout_of(cfg).slot_pages);
  else place_slots(cfg, slot_stride);
  return cfg;
endfunction

function automatic void plans_random(int count);
  for (int i = 0; i < count; i++) plans.push_back(plan_random());
endfunction

// =============================================================================
// Directed sequences
// =============================================================================

typedef struct {
  cfg_t  cfg;
  bit    pass;
  string name;
} commit_case_t;

// Each case changes one field of a passing set, or places the slots at an edge.
function automatic void plans_commit_cases();
  commit_case_t    cases [$];
  commit_case_t    item;
  cfg_t            base;
  cfg_t            cfg;
  longint unsigned pages;
  string           why;

  base = first_cfg(64, 64, 1'b1, 5);

  // the reset set has every base at zero and must be refused
  plans.push_back(plan_plain());
  plans[$].commit = 1'b1;
  good_cfg        = base;

  // ranges
  for (int i = 0; i < 22; i++) begin
    cfg = base;
    case (i)
      0: begin
        cfg.width = 63;
        item.pass = 0;
      end
      1: begin
        cfg.width = 64;
        item.pass = 1;
      end
      2: begin
        cfg.width = 4096;
        item.pass = MAX_WIDTH >= 4096;
      end
      3: begin
        cfg.width = 4097;
        item.pass = 0;
      end
      4: begin
        cfg.width = 0;
        item.pass = 0;
      end
      5: begin
        cfg.height = 63;
        item.pass  = 0;
      end
      6: begin
        cfg.height = 4096;
        item.pass  = MAX_HEIGHT >= 4096;
      end
      7: begin
        cfg.height = 4097;
        item.pass  = 0;
      end
      8: begin
        cfg.height = 8191;
        item.pass  = 0;
      end
      9: begin
        cfg.search_range = 3;
        item.pass = 0;
      end
      10: begin
        cfg.search_range = 4;
        item.pass = 1;
      end
      11: begin
        cfg.search_range = 16;
        item.pass = 1;
      end
      12: begin
        cfg.search_range = 17;
        item.pass = 0;
      end
      13: begin
        cfg.hist_depth = 0;
        item.pass = 0;
      end
      14: begin
        cfg.hist_depth = 1;
        item.pass = 1;
      end
      15: begin
        cfg.hist_depth = 6;
        item.pass = 0;
      end
      16: begin
        cfg.hist_depth = 7;
        item.pass = 0;
      end
      17: begin
        cfg.weight = 256;
        item.pass  = 1;
      end
      18: begin
        cfg.weight = 257;
        item.pass  = 0;
      end
      19: begin
        cfg.weight = 0;
        item.pass  = 1;
      end
      20: begin
        cfg.depth        = DEPTH_16;
        cfg.block16      = 1'b0;
        cfg.excl_mult    = 8'd255;
        cfg.cut_fraction = 8'd0;
        cfg.penalty      = 8'd255;
        item.pass        = 1;
      end
      default: begin
        cfg.depth        = DEPTH_10;
        cfg.excl_mult    = 8'd0;
        cfg.cut_fraction = 8'd255;
        item.pass        = 1;
      end
    endcase
    // large frames need slots that far apart
    pages = layout_of(cfg).slot_pages;
    if (item.pass && pages > slot_stride) place_slots(cfg, pages);
    item.cfg  = cfg;
    item.name = $sformatf("range case %0d", i);
    cases.push_back(item);
  end

  // slot placement at the committed size
  pages = layout_of(base).slot_pages;
  for (int i = 0; i < 6; i++) begin
    cfg = base;
    for (int s = 0; s < NUM_SLOTS; s++) cfg.slot_base[s] = PAGE_W'(64'h100 + s * pages);
    case (i)
      0: item.pass = 1;  // slots touch
      1: begin
        cfg.slot_base[3] = cfg.slot_base[2] + PAGE_W'(pages - 1);
        item.pass = 0;
      end
      2: begin
        cfg.slot_base[5] = cfg.slot_base[0];
        item.pass = 0;
      end
      3: begin
        cfg.slot_base[4] = PAGE_W'((64'd1 << PAGE_W) - pages);
        item.pass = 1;
      end
      4: begin
        cfg.slot_base[1] = PAGE_W'((64'd1 << PAGE_W) - pages + 1);
        item.pass = 0;
      end
      default: begin
        // a larger frame makes touching slots overlap
        cfg.width = 128;
        item.pass = 0;
      end
    endcase
    item.cfg  = cfg;
    item.name = $sformatf("placement case %0d", i);
    cases.push_back(item);
  end

  foreach (cases[i]) begin
    if (commit_passes(cases[i].cfg, why) != cases[i].pass)
      fail($sformatf(
           "testbench: %s expected %s, rules say %s",
           cases[i].name,
           cases[i].pass ? "pass" : "refuse",
           why
           ));
    plans.push_back(plan_commit(cases[i].cfg));
    plans.push_back(plan_plain());
  end
endfunction

function automatic void plans_flush_causes();
  cfg_t  cfg;
  plan_t plan;
  cfg = first_cfg(64, 64, 1'b1, 5);
  plans.push_back(plan_commit(cfg));
  repeat (5) plans.push_back(plan_plain());

  // flush request
  plan       = plan_plain();
  plan.flush = 1'b1;
  plans.push_back(plan);
  repeat (2) plans.push_back(plan_plain());

  // each field of the size
  for (int field = 0; field < 4; field++) begin
    case (field)
      0: cfg.width = cfg.width + 16;
      1: cfg.height = cfg.height + 8;
      2: cfg.depth = depth_e'((int'(cfg.depth) + 1) % 4);
      default: cfg.block16 = !cfg.block16;
    endcase
    plans.push_back(plan_commit(cfg));
    repeat (2) plans.push_back(plan_plain());
  end

  // base change, behind a frame that is emitted late and a slow read
  plan            = plan_plain();
  plan.emit_hold  = 1500;
  plan.long_reads = 1;
  plans.push_back(plan);
  place_slots(cfg, slot_stride);
  plans.push_back(plan_commit(cfg));
  repeat (2) plans.push_back(plan_plain());

  // malformed frame, then extra lines
  plan           = plan_plain();
  plan.malformed = 1'b1;
  plans.push_back(plan);
  repeat (2) plans.push_back(plan_plain());
  plan             = plan_plain();
  plan.extra_lines = 1'b1;
  plans.push_back(plan);
  repeat (2) plans.push_back(plan_plain());

  // changes that do not flush
  cfg.hist_depth   = 3;
  cfg.search_range = 5;
  cfg.excl_mult    = 17;
  cfg.weight       = 100;
  plans.push_back(plan_commit(cfg));
  repeat (2) plans.push_back(plan_plain());
  plans.push_back(plan_commit(cfg));
  repeat (2) plans.push_back(plan_plain());
endfunction

function automatic void plans_history();
  cfg_t cfg;
  cfg = first_cfg(64, 64, 1'b1, 1);
  for (int depth = 1; depth <= 5; depth++) begin
    cfg.hist_depth = 3'(depth);
    plans.push_back(plan_commit(cfg));
    repeat (5) plans.push_back(plan_plain());
  end
  // depth changes keep the list
  for (int i = 0; i < 8; i++) begin
    cfg.hist_depth = i % 2 ? 3'd5 : 3'(urange(1, 4));
    plans.push_back(plan_commit(cfg));
  end
endfunction

// =============================================================================
// Steered-angle sequences
// =============================================================================

int angle_next = 0;  // index of the next frame in sequence

function automatic cfg_t with_angles(cfg_t base, int angles);
  cfg_t cfg;
  cfg        = base;
  cfg.angles = ANGLES_W'(angles);
  angle_next = urange(0, angles - 1);
  return cfg;
endfunction

// the frame's index follows the cycle, or breaks it, or lies outside it
function automatic void set_steer(ref plan_t plan, input int angles, int break_pct, int range_pct);
  if (angles >= 2 && chance(range_pct)) begin
    plan.steer = urange(angles, (1 << STEER_W) - 1);
    angle_next = (angle_next + 1) % angles;
  end else if (angles >= 2 && chance(break_pct)) begin
    plan.steer = (angle_next + urange(1, angles - 1)) % angles;
    angle_next = (plan.steer + 1) % angles;
  end else begin
    plan.steer = angles >= 2 ? angle_next : urange(0, (1 << STEER_W) - 1);
    angle_next = (angle_next + 1) % (angles >= 2 ? angles : 1);
  end
endfunction

function automatic void plans_angles(int count, int break_pct, int range_pct);
  for (int i = 0; i < count; i++) begin
    plan_t plan;
    plan = plan_random();
    set_steer(plan, angles_of(plan.write_cfg ? plan.cfg : good_cfg), break_pct, range_pct);
    plans.push_back(plan);
  end
endfunction

function automatic void plans_angles_commit(cfg_t cfg, int count, int break_pct, int range_pct);
  plan_t plan;
  plan = plan_commit(cfg);
  set_steer(plan, angles_of(cfg), break_pct, range_pct);
  plans.push_back(plan);
  for (int i = 1; i < count; i++) begin
    plan = plan_plain();
    set_steer(plan, angles_of(cfg), break_pct, range_pct);
    if (chance(knobs.write_err_pct)) plan.write_err_row = -2;
    plans.push_back(plan);
  end
endfunction

// ANGLES 0, 6 and 7 are refused, 1 to 5 pass
function automatic void plans_angles_check();
  cfg_t cfg;
  cfg = first_cfg(64, 64, 1'b1, 5);
  plans_angles_commit(with_angles(cfg, 1), 2, 0, 0);
  for (int angles = 0; angles < 8; angles++) begin
    cfg_t  trial;
    plan_t plan;
    trial        = cfg;
    trial.angles = ANGLES_W'(angles);
    plan         = plan_commit(trial);
    if (angles >= 1 && angles <= MAX_ANGLES) begin
      cfg        = trial;
      angle_next = 0;
    end
    set_steer(plan, angles_of(cfg), 0, 0);
    plans.push_back(plan);
    plan = plan_plain();
    set_steer(plan, angles_of(cfg), 0, 0);
    plans.push_back(plan);
  end
  good_cfg = cfg;
endfunction

// =============================================================================
// Test table
// =============================================================================

function automatic void setup_test();
  plan_t plan;
  knobs_default();
  set_sizes('{64, 72, 100, 128, 200, 256}, '{64, 72, 96, 128});

  case (test_name)
    "smoke": begin
      knobs.read_pct = 10;
      plans.push_back(plan_commit(first_cfg(64, 64, 1'b1, 5)));
      repeat (7) plans.push_back(plan_plain());
      need_refs[4] = 2;
    end

    "random": begin
      knobs.commit_pct     = 30;
      knobs.bad_commit_pct = 20;
      knobs.flush_pct      = 6;
      knobs.malformed_pct  = 6;
      knobs.extra_pct      = 4;
      knobs.cut_pct        = 15;
      knobs.write_err_pct  = 10;
      knobs.read_err_pct   = 3;
      knobs.long_read_pct  = 2;
      knobs.long_read_len  = 1500;
      knobs.churn_pct      = 2;
      knobs.desc_ready_pct = urange(40, 100);
      knobs.desc_stall_pct = urange(0, 2);
      knobs.ack_max        = urange(40, 800);
      knobs.emit_max       = urange(20, 400);
      knobs.gap_max        = urange(0, 20);
      plans.push_back(plan_commit(random_cfg(first_cfg(64, 64, 1'b1, 5), 1'b1, 1'b1)));
      plans_random(40);
      need_frames = 30;
    end

    "slow_ack": begin
      knobs.gap_max  = 0;
      knobs.ack_min  = 400;
      knobs.ack_max  = 2500;
      knobs.read_pct = 30;
      plans.push_back(plan_commit(first_cfg(64, 64, 1'b1, 5)));
      repeat (9) plans.push_back(plan_plain());
      plans.push_back(plan_commit(first_cfg(128, 64, 1'b0, 5)));
      repeat (9) plans.push_back(plan_plain());
      need_wait[WAIT_TAG] = 4;
      need_refs[4]        = 8;
    end

    "commit": begin
      plans_commit_cases();
      need_refused = 15;
      need_wait[WAIT_CONFIG] = 1;
    end

    "commit_cycle": begin
      plans.push_back(plan_commit(first_cfg(64, 64, 1'b1, 5)));
      for (int i = 0; i < 12; i++) begin
        plan       = plan_commit(good_cfg);
        plan.churn = 1'b1;
        plans.push_back(plan);
        plans.push_back(plan_plain());
      end
    end

    "flush": begin
      plans_flush_causes();
      for (int c = 0; c < NUM_FLUSHES; c++) need_flush[c] = 1;
      need_flush[FLUSH_SIZE]   = 4;
      need_flush[FLUSH_ANGLES] = 0;
      need_wait[WAIT_DRAIN]  = 1;
    end

    "history": begin
      plans_history();
      for (int r = 0; r <= NUM_REFS; r++) need_refs[r] = 1;
    end

    "scene_cut": begin
      // frame 8 is a cut decided late, so frame 10 waits for it
      plans.push_back(plan_commit(first_cfg(64, 64, 1'b1, 4)));
      for (int i = 1; i < 14; i++) begin
        plan = plan_plain();
        if (i == 8) begin
          plan.cut           = 1'b1;
          plan.decision_hold = 2500;
        end
        plans.push_back(plan);
      end
      knobs.cut_pct = 35;
      plans.push_back(plan_commit(first_cfg(64, 64, 1'b0, 5)));
      plans_random(20);
      need_wait[WAIT_DECISION] = 1;
      need_cut_drops           = 3;
    end

    "write_err": begin
      knobs.write_err_pct = 70;
      knobs.ack_max       = 300;
      plans.push_back(plan_commit(first_cfg(100, 96, 1'b0, 5)));
      plans_random(16);
      need_write_errors = 8;
    end

    "read_err": begin
      knobs.read_pct     = 25;
      knobs.read_err_pct = 25;
      plans.push_back(plan_commit(first_cfg(128, 64, 1'b0, 5)));
      plans_random(12);
      need_read_errors      = 20;
      need_requester_errors = 1;
    end

    "read_limit": begin
      // one reference, so every burst reads the same slot
      knobs.read_pct = 100;
      knobs.read_min = 150;
      knobs.read_max = 250;
      plans.push_back(plan_commit(first_cfg(256, 128, 1'b0, 2)));
      repeat (3) plans.push_back(plan_plain());
      need_open_reads = MAX_RD_OUTSTANDING;
    end

    "read_err_late": begin
      knobs.gap_max       = 0;
      knobs.long_read_len = 2500;
      knobs.late_err_pct  = 100;
      plans.push_back(plan_commit(first_cfg(64, 64, 1'b1, 5)));
      for (int i = 0; i < 14; i++) begin
        plan            = plan_plain();
        plan.long_reads = 2;
        plans.push_back(plan);
      end
      need_read_errors = 10;
      need_late_errors = 2;
    end

    "read_hold": begin
      knobs.gap_max = 0;
      knobs.long_read_len = 2500;
      plans.push_back(plan_commit(first_cfg(64, 64, 1'b1, 5)));
      for (int i = 0; i < 14; i++) begin
        plan            = plan_plain();
        plan.long_reads = 2;
        plans.push_back(plan);
      end
      need_wait[WAIT_SLOT_READ] = 2;
    end

    "fast": begin
      // every delay at its least, so holds end in the cycle a start of frame is asked for
      knobs.gap_max        = 0;
      knobs.row_gap_max    = 0;
      knobs.desc_ready_pct = 100;
      knobs.desc_stall_pct = 0;
      knobs.bsum_valid_pct = 100;
      knobs.decision_max   = 1;
      knobs.filter_min     = 0;
      knobs.filter_max     = 1;
      knobs.emit_min       = 0;
      knobs.emit_max       = 1;
      knobs.release_min    = 0;
      knobs.release_max    = 1;
      knobs.ack_min        = 0;
      knobs.ack_max        = 2;
      knobs.read_min       = 1;
      knobs.read_max       = 3;
      knobs.cut_pct        = 20;
      knobs.flush_pct      = 5;
      plans.push_back(plan_commit(first_cfg(64, 64, 1'b1, 5)));
      plans_random(30);
      knobs.commit_pct = 50;
      plans_random(20);
      need_frames = 50;
    end

    "commit_wait": begin
      // COMMIT and FLUSH land while a start of frame waits for its slot, so the
      // frame or the next one takes them
      knobs.gap_max         = 0;
      knobs.filter_min      = 300;
      knobs.filter_max      = 900;
      knobs.size_change_pct = 30;
      knobs.base_change_pct = 20;
      knobs.commit_pct      = 100;
      knobs.flush_pct       = 30;
      plans.push_back(plan_commit(first_cfg(64, 64, 1'b1, 5)));
      for (int i = 0; i < 16; i++) begin
        plan      = plan_random();
        plan.late = urange(1, 500);
        plans.push_back(plan);
        plans.push_back(plan_plain());
      end
    end

    "slot_ref": begin
      // frame n-2 still references the slot of frame n until its last block is filtered
      knobs.gap_max    = 0;
      knobs.filter_min = 600;
      knobs.filter_max = 1200;
      knobs.emit_max   = 10;
      plans.push_back(plan_commit(first_cfg(64, 64, 1'b1, 5)));
      repeat (13) plans.push_back(plan_plain());
      need_wait[WAIT_SLOT_REF] = 4;
    end

    "ctx_busy": begin
      knobs.gap_max  = 0;
      knobs.emit_min = 1200;
      knobs.emit_max = 2500;
      plans.push_back(plan_commit(first_cfg(64, 64, 1'b1, 3)));
      repeat (11) plans.push_back(plan_plain());
      need_wait[WAIT_TAG] = 4;
    end

    "desc_backpressure": begin
      knobs.desc_ready_pct = 15;
      knobs.desc_stall_pct = 4;
      knobs.desc_stall_min = 50;
      knobs.desc_stall_max = 400;
      knobs.bsum_valid_pct = 50;
      knobs.read_pct       = 8;
      set_sizes('{64, 100, 520}, '{64, 80});
      knobs.commit_pct = 40;
      // four rows fit the line buffer only at 8x8 blocks
      plans.push_back(plan_commit(first_cfg(4096, 64, 1'b0, 5)));
      plans.push_back(plan_commit(random_cfg(good_cfg, 1'b1, 1'b1)));
      plans_random(8);
      need_open_rows = 4;
    end

    "rows_b8": begin
      // at 8x8 blocks the line buffer holds six block rows, all of them unscheduled
      knobs.row_limit      = LB_LINES / 8;
      knobs.row_gap_max    = 2;
      knobs.desc_ready_pct = 60;
      knobs.desc_stall_pct = 3;
      knobs.desc_stall_min = 300;
      knobs.desc_stall_max = 600;
      plans.push_back(plan_commit(first_cfg(128, 96, 1'b0, 5)));
      repeat (5) plans.push_back(plan_plain());
      need_open_rows = 6;
    end

    "reset": begin
      knobs.commit_pct     = 20;
      knobs.bad_commit_pct = 10;
      knobs.cut_pct        = 10;
      knobs.write_err_pct  = 10;
      knobs.read_err_pct   = 3;
      knobs.ack_max        = 500;
      knobs.reset_pct      = 10;
      knobs.reset_any_pct  = 8;
      plans.push_back(plan_commit(random_cfg(first_cfg(64, 64, 1'b1, 5), 1'b1, 1'b1)));
      plans_random(30);
      for (int i = 4; i < plans.size(); i += 6) plans[i].reset_row = -2;
      need_resets = 4;
    end

    "enable": begin
      plans.push_back(plan_commit(first_cfg(64, 64, 1'b1, 5)));
      for (int i = 0; i < 8; i++) begin
        plan            = plan_plain();
        plan.enable_low = i % 2 ? 300 : 0;
        if (i == 3) plan.commit = 1'b1;
        if (i == 5) plan.flush = 1'b1;
        plans.push_back(plan);
      end
      need_wait[WAIT_ENABLE] = 4;
    end

    // K changes flush like a size change, a commit of the same K does not
    "angles_flush": begin
      cfg_t cfg;
      cfg = first_cfg(64, 64, 1'b1, 5);
      plans_angles_commit(with_angles(cfg, 1), 4, 0, 0);
      plans_angles_commit(with_angles(cfg, 3), 5, 0, 0);
      plans_angles_commit(cfg, 3, 0, 0);
      plans_angles_commit(with_angles(cfg, 5), 7, 0, 0);
      plans_angles_commit(with_angles(cfg, 2), 4, 0, 0);
      plans_angles_commit(with_angles(cfg, 1), 4, 0, 0);
      plans_angles_commit(with_angles(cfg, 4), 6, 0, 0);
      plans_angles_commit(with_angles(cfg, 3), 4, 0, 0);
      need_flush[FLUSH_ANGLES]       = 6;
      need_angle[ANGLE_IN_SEQUENCE]  = 20;
      for (int k = 1; k <= MAX_ANGLES; k++) need_angles_k[k] = 3;
      need_refs[4] = 2;
    end

    // Write errors leave failed frames in the list, which keep their distance,
    // so no reference repeats an angle and no angle error follows.
    "angles_failed_k3", "angles_failed_k5": begin
      cfg_t cfg;
      int   angles;
      angles              = test_name == "angles_failed_k3" ? 3 : 5;
      knobs.write_err_pct = 45;
      knobs.ack_min       = 2;
      knobs.ack_max       = urange(30, 200);
      knobs.gap_max       = 40;
      knobs.read_pct      = 25;
      cfg = first_cfg(100, 96, 1'b0, urange(1, 5));
      plans_angles_commit(with_angles(cfg, angles), 30, 0, 0);
      need_write_errors             = 8;
      need_failed_refs              = 4;
      need_angle[ANGLE_IN_SEQUENCE] = 15;
    end

    "angles_break": begin
      cfg_t cfg;
      cfg = first_cfg(64, 64, 1'b1, 5);
      plans_angles_commit(with_angles(cfg, 3), 24, 20, 12);
      plans_angles_commit(with_angles(cfg, 5), 24, 20, 12);
      plans_angles_commit(with_angles(cfg, 2), 12, 20, 12);
      need_angle[ANGLE_BREAK] = 4;
      need_angle[ANGLE_RANGE] = 4;
      need_angle[ANGLE_FIRST] = 6;
    end

    // reference availability follows the list at K = 5, whatever HISTORY_DEPTH says
    "angles_list": begin
      cfg_t cfg;
      cfg = with_angles(first_cfg(64, 64, 1'b1, 1), 5);
      plans_angles_commit(cfg, 6, 0, 0);
      for (int depth = 1; depth <= 5; depth++) begin
        plan_t plan;
        cfg.hist_depth = 3'(depth);
        plan = plan_commit(cfg);
        set_steer(plan, 5, 0, 0);
        plans.push_back(plan);
        repeat (4) begin
          plan = plan_plain();
          set_steer(plan, 5, 0, 0);
          plans.push_back(plan);
        end
      end
      need_refs[4]  = 20;
      need_frames   = 31;
    end

    // K = 1 ignores the steering index
    "angles_k1": begin
      cfg_t cfg;
      knobs.cut_pct       = 10;
      knobs.write_err_pct = 15;
      cfg = with_angles(first_cfg(64, 64, 1'b1, 1), 1);
      for (int depth = 1; depth <= 5; depth++) begin
        cfg.hist_depth = 3'(depth);
        plans_angles_commit(cfg, 5, 0, 0);
      end
      for (int r = 0; r <= NUM_REFS; r++) need_refs[r] = 1;
      need_angles_k[1] = 25;
    end

    "angles_commit": begin
      plans_angles_check();
      need_refused = 3;
    end

    "angles_random": begin
      knobs.commit_pct     = 25;
      knobs.bad_commit_pct = 10;
      knobs.flush_pct      = 5;
      knobs.malformed_pct  = 5;
      knobs.extra_pct      = 3;
      knobs.cut_pct        = 12;
      knobs.write_err_pct  = 15;
      knobs.read_err_pct   = 3;
      knobs.ack_max        = urange(40, 600);
      knobs.gap_max        = urange(0, 20);
      good_cfg = with_angles(random_cfg(first_cfg(64, 64, 1'b1, 5), 1'b1, 1'b1), urange(2, 5));
      plans_angles_commit(good_cfg, 1, 0, 0);
      for (int i = 0; i < 5; i++) begin
        plans_angles(6, 8, 4);
        good_cfg = with_angles(good_cfg, urange(1, 5));
        plans_angles_commit(good_cfg, 1, 8, 4);
      end
      need_frames = 30;
      need_angle[ANGLE_IN_SEQUENCE] = 5;
    end

    default: $fatal(1, "unknown test %s", test_name);
  endcase
endfunction
