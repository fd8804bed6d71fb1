// =============================================================================
// tb_tests_spatial.svh : tests of the spatial filter at the ports
// =============================================================================

// ===========================================================================
// Register sets
// ===========================================================================

function automatic vtnr_tb_cfg spatial_set(int unsigned width, int unsigned height,
                                           int unsigned depth_code, bit block16,
                                           int unsigned area = 0);
  vtnr_tb_cfg set = new();
  set.area = area;
  if (!set.randomize() with {
        size_kind == SIZE_SMALL;
        hist_depth == 5;
        weight == 256;
      })
    vtnr_tb_log::error("register set randomization failed");
  set.width      = width;
  set.height     = height;
  set.depth_code = depth_code;
  set.block16    = block16;
  set.place_slots();
  return set;
endfunction

function automatic void spatial_settings(vtnr_tb_cfg set, bit enable, int unsigned strength,
                                         int unsigned threshold, int unsigned gain);
  set.sp_enable    = enable;
  set.sp_strength  = strength;
  set.sp_threshold = threshold;
  set.sp_gain      = gain;
endfunction

// Edge weight of section 8.8 for a contrast
function automatic int unsigned spatial_weight(int unsigned contrast, int unsigned threshold,
                                               int unsigned gain);
  int unsigned excess = (contrast > threshold) ? contrast - threshold : 0;
  int unsigned weight;
  if (excess > 4096) excess = 4096;
  weight = (excess * gain) >> 4;
  return (weight > 256) ? 256 : weight;
endfunction

// Commits the set with FLUSH and sends static frames of the pattern, then
// drains. Every frame is then its own filter input. Where every window that
// holds the edge or line reaches full edge weight, or at STRENGTH 0, the
// output must equal the input away from the border, whatever the model says.
// A diagonal line is left out, because a window three steps off it holds
// line pixels that none of the four directions samples.
task automatic spatial_pattern_pass(vtnr_pattern_scene pattern, vtnr_tb_cfg set, int frames);
  bit identity;
  bit sampled;

  sampled  = pattern.pattern != PATTERN_LINE || pattern.angle inside {0, 90};
  identity = set.sp_strength == 0 || pattern.pattern == PATTERN_UNIFORM ||
      (sampled && spatial_weight(pattern.contrast(), set.sp_threshold, set.sp_gain) == 256);
  scoreboard.check_identity  = identity;
  scoreboard.identity_margin = (pattern.pattern == PATTERN_UNIFORM) ? 0 : 2;
  scoreboard.identity_pix    = new[set.width * set.height];
  foreach (scoreboard.identity_pix[i])
    scoreboard.identity_pix[i] = pattern.masked(pattern.base[i]);
  cfg = set;
  program_set(set);
  apb.write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT | CTRL_FLUSH);
  vtnr_tb_log::info($sformatf("pattern %s, %s, output equal to input %0b", pattern.describe(),
                              set.describe(), identity));
  send_frames(pattern, frames);
  drain_pass();
  scoreboard.check_identity = 1'b0;
endtask

// ===========================================================================
// Uniform and all-equal frames
// ===========================================================================

task automatic test_spatial_uniform();
  reset_block(10);
  random_memory();
  for (int pass = 0; pass < 8; pass++) begin
    vtnr_tb_cfg        set;
    vtnr_pattern_scene pattern;
    int unsigned       depth_code = pass % 4;
    int unsigned       full;
    int unsigned       value;

    set = (pass < 4) ? spatial_set(64, 64, depth_code, 1'b1, pass) :
                       spatial_set(72, 68, depth_code, 1'b0, pass);
    set.sp_enable = 1'b1;
    full = (set.depth_bits() == 16) ? 65535 : (1 << set.depth_bits()) - 1;
    case (pass % 3)
      0:       value = 0;
      1:       value = full;
      default: value = $urandom_range(1, full - 1);
    endcase
    pattern = new(set.width, set.height, set.depth_bits(), PATTERN_UNIFORM, 0, value, value);
    spatial_pattern_pass(pattern, set, 3);
  end
endtask

// Static content, so every candidate equals the current pixel and the filter
// sees the input frame itself.
task automatic test_spatial_equal();
  reset_block(10);
  cfg = new();
  if (!cfg.randomize() with {
        size_kind == SIZE_SMALL;
        width <= 160;
        height <= 96;
        hist_depth == 5;
      })
    vtnr_tb_log::error("register set randomization failed");
  cfg.draw_spatial();
  cfg.sp_enable = 1'b1;
  scene = new_scene(cfg, SCENE_STATIC);
  random_memory();
  commit_set(cfg);
  send_frames(scene, 4);

  // the same content through new settings of the filter alone
  wait_queued_below(cfg.width * cfg.height / 2);
  cfg.draw_spatial();
  cfg.sp_enable = 1'b1;
  commit_set(cfg);
  send_frames(scene, 3);
endtask

// ===========================================================================
// Step edges and thin lines
// ===========================================================================

// Settings at the extremes of THRESHOLD, GAIN and STRENGTH, relative to the
// contrast of the pattern: full weight, the weight just above and at zero,
// GAIN 0, GAIN 1, STRENGTH 0 and a middle setting.
function automatic void spatial_extremes(int unsigned contrast, int unsigned full,
                                         output int unsigned strength[$],
                                         output int unsigned threshold[$],
                                         output int unsigned gain[$]);
  strength  = '{256, 256, 256, 256, 256, 256, 0, 128, 256};
  threshold = '{0, contrast - 1, contrast, 65535, 0, 0, 0, full / 8, contrast / 2};
  gain      = '{255, 255, 255, 255, 0, 1, 255, 16, 16};
endfunction

task automatic test_spatial_patterns(pattern_e kind);
  int unsigned depth = 8;
  int unsigned low;
  int unsigned high;
  int unsigned full;
  int unsigned strength [$];
  int unsigned threshold[$];
  int unsigned gain     [$];
  int unsigned angles   [4] = '{0, 45, 90, 135};
  int unsigned pass = 0;

  void'($value$plusargs("depth=%d", depth));
  reset_block(10);
  random_memory();
  full = (depth == 16) ? 65535 : (1 << depth) - 1;
  low  = (depth == 16) ? 10000 : 40;
  high = (depth == 16) ? 45000 : 180;
  spatial_extremes(high - low, full, strength, threshold, gain);

  // the one-pixel line of 10,000 and 45,000 at THRESHOLD 2,000, dark and
  // then bright
  if (depth == 16) begin
    repeat (2) begin
      strength.push_back(256);
      threshold.push_back(2000);
      gain.push_back(16);
    end
  end

  foreach (angles[a]) begin
    foreach (strength[s]) begin
      vtnr_tb_cfg        set;
      vtnr_pattern_scene pattern;
      bit                dark_line = (kind == PATTERN_LINE) && (s % 2 == 1);

      set = (kind == PATTERN_STEP) ? spatial_set(64, 64, (depth == 16) ? 3 : 0, 1'b1, pass % 8) :
                                     spatial_set(70, 66, (depth == 16) ? 3 : 0, 1'b0, pass % 8);
      spatial_settings(set, 1'b1, strength[s], threshold[s], gain[s]);
      pattern = new(set.width, set.height, set.depth_bits(), kind, angles[a],
                    dark_line ? high : low, dark_line ? low : high);
      spatial_pattern_pass(pattern, set, 2);
      pass++;
    end
  end
endtask

// ===========================================================================
// ENABLE and WIDTH between frames
// ===========================================================================

// Frames back to back at full rate, each new set committed in the middle of
// the frame before it, so that every boundary is taken with the filter
// still completing the earlier frame.
task automatic test_spatial_changes();
  int unsigned widths [$] = '{96, 96, 96, 96, 128, 128, 80, 80, 96, 96, 96};
  bit          enables[$] = '{1, 1, 0, 1, 1, 0, 0, 1, 1, 0, 0};
  int unsigned beats;

  reset_block(10);
  random_memory();
  foreach (widths[i]) begin
    vtnr_tb_cfg set = spatial_set(widths[i], 72, 1, 1'b0, i);
    set.draw_spatial();
    set.sp_enable = enables[i];
    if (i > 0) begin
      wait_queued_below(beats / 2);
      if (widths[i] == widths[i-1]) set.slot_base = cfg.slot_base;
    end
    cfg = set;
    commit_set(set);
    scene = new_scene(set, (i % 2 == 0) ? SCENE_SMOOTH : SCENE_SPECKLE);
    beats = send_frame(scene);
    beats = send_frame(scene);
  end
endtask

// ===========================================================================
// Output back pressure
// ===========================================================================

// 70% random TREADY, then TREADY held low for three lines while the filter
// holds lines of a frame, and for 20,000 cycles while it completes the last
// two lines of one.
task automatic test_spatial_sink();
  int unsigned beats;

  reset_block(10);
  cfg = spatial_set(112, 80, 2, 1'b1);
  cfg.sp_enable = 1'b1;
  scene = new_scene(cfg, SCENE_SPECKLE);
  random_memory();
  perf.configure(cfg.width, cfg.height, cfg.block(), 0);
  perf_inflight_only = 1'b1;
  perf_label = "spatial filter on, output held low";
  sink.ready_percent = 70;
  commit_set(cfg);
  send_frames(scene, 3);
  wait_source_idle();
  sink.ready_percent = 100;

  for (int f = 0; f < 4; f++) begin
    longint unsigned sent = sink.pixels_out;
    beats = send_frame(scene);
    while (sink.pixels_out < sent + cfg.width * 5) @(posedge clk);
    sink.hold = 1'b1;
    repeat (3 * cfg.width) @(posedge clk);
    sink.hold = 1'b0;
  end

  // held within the last two lines of the final frame
  wait_source_idle();
  while (sink.pixels_out < longint'(monitor.frames_begun) * cfg.width * cfg.height - cfg.width)
    @(posedge clk);
  sink.hold = 1'b1;
  repeat (20000) @(posedge clk);
  sink.hold = 1'b0;
endtask

// ===========================================================================
// Reset while the filter holds lines
// ===========================================================================

task automatic spatial_first_cycle_write(vtnr_tb_cfg set);
  logic [31:0] data;
  logic        slverr;
  apb.transfer(1'b1, REG_SPATIAL, set.spatial_word(), 4'hF, data, slverr, 1'b0);
  apb.check(REG_SPATIAL, set.spatial_word(), 32'hFFFF_FFFF, "SPATIAL written in the first cycle");
endtask

task automatic test_spatial_reset();
  vtnr_tb_cfg      next;
  longint unsigned frame_pixels;
  longint unsigned accepted;

  reset_block(10);
  cfg = spatial_set(128, 72, 0, 1'b1);
  cfg.sp_enable = 1'b1;
  scene = new_scene(cfg, SCENE_SMOOTH);
  random_memory();
  source.gap_percent = 10;
  commit_set(cfg);
  send_frames(scene, 4);

  // reset with frame 2 partly sent, a start of frame presented through the
  // reset and an APB write in the first cycle after it
  frame_pixels = cfg.width * cfg.height;
  while (sink.pixels_out < 2 * frame_pixels + 3 * cfg.width + 17) @(posedge clk);
  next = spatial_set(96, 80, 3, 1'b0, 1);
  next.draw_spatial();
  next.sp_enable = 1'b1;
  @(posedge clk);
  rst_n <= 1'b0;
  source.abort();
  scene = new_scene(next, SCENE_SPECKLE);
  void'(send_frame(scene));
  reset_block($urandom_range(1, 5), 1'b1);
  accepted = monitor.beats_accepted;
  spatial_first_cycle_write(next);
  repeat (200) @(posedge clk);
  if (monitor.beats_accepted != accepted)
    vtnr_tb_log::error($sformatf("%0d beats accepted before any commit after the reset",
                                 monitor.beats_accepted - accepted));
  cfg = next;
  commit_set(next);
  send_frames(scene, 3);

  // reset while the filter completes the last two lines of the final frame
  wait_source_idle();
  frame_pixels = next.width * next.height;
  while (sink.pixels_out < longint'(monitor.frames_begun) * frame_pixels - next.width - 5)
    @(posedge clk);
  reset_block($urandom_range(1, 5));
  spatial_first_cycle_write(next);
  commit_set(next);
  send_frames(scene, 2);
endtask

// ===========================================================================
// Cost of a frame boundary
// ===========================================================================

// One input sequence runs twice from reset with fixed memory timing, the
// source always valid and the sink always ready, first with the filter off
// and then on. With nothing lost at the boundaries the input is taken in
// the same cycles in both passes, and line y of a frame leaves the filter a
// fixed number of cycles after line y + 2 left the block without it. The
// frames keep their width and ENABLE and take new filter settings in the
// middle of the run.
longint unsigned spatial_in_cycles [2][$];
longint unsigned spatial_out_cycles[2][$];
int              spatial_pass = -1;
longint unsigned spatial_origin = 0;

always @(posedge clk) begin
  if (rst_n === 1'b1 && spatial_pass >= 0) begin
    if (s_if.tvalid === 1'b1 && s_if.tready === 1'b1) begin
      if (spatial_in_cycles[spatial_pass].size() == 0 && s_if.tuser === 1'b1)
        spatial_origin = s_if.cycle;
      if (s_if.tlast === 1'b1)
        spatial_in_cycles[spatial_pass].push_back(s_if.cycle - spatial_origin);
    end
    if (m_if.tvalid === 1'b1 && m_if.tready === 1'b1 && m_if.tlast === 1'b1)
      spatial_out_cycles[spatial_pass].push_back(m_if.cycle - spatial_origin);
  end
end

task automatic test_spatial_boundary();
  int unsigned width = 256;
  int unsigned height = 96;
  int unsigned block16 = 1;
  int unsigned frames = 6;
  pix_array_t  inputs[$];
  vtnr_tb_cfg  first;
  vtnr_tb_cfg  second;
  longint      delay_min = 0;
  longint      delay_max = 0;
  longint      input_lost = 0;
  bit          measured = 1'b0;
  bit          ok;

  void'($value$plusargs("width=%d", width));
  void'($value$plusargs("height=%d", height));
  void'($value$plusargs("block16=%d", block16));
  if (frames_override != 0) frames = frames_override;
  first = spatial_set(width, height, 1, block16[0]);
  spatial_settings(first, 1'b1, 256, 64, 16);
  second = first.copy();
  spatial_settings(second, 1'b1, 160, 200, 255);
  scene = new_scene(first, SCENE_SPECKLE);
  repeat (frames) inputs.push_back(scene.next_frame());

  for (int pass = 0; pass < 2; pass++) begin
    reset_block(10);
    if (pass == 1) clear_slots(first);
    u_mem.set_read_latency(200);
    u_mem.set_ready_percent(100, 100, 100);
    u_mem.set_resp_gap_percent(0, 0);
    u_mem.set_reorder(1'b0);
    source.gap_percent = 0;
    sink.ready_percent = 100;
    first.sp_enable  = pass[0];
    second.sp_enable = pass[0];
    cfg = first;
    spatial_pass = pass;
    commit_set(first);
    foreach (inputs[f]) begin
      int where;
      source.push(vtnr_scene::build(inputs[f], width, height, SHAPE_NORMAL, where));
    end
    while (monitor.frames_begun < frames / 2) @(posedge clk);
    cfg = second;
    commit_set(second);
    drain_pass();
    spatial_pass = -1;
  end

  // input lines taken in the same cycles
  if (spatial_in_cycles[0].size() != frames * height ||
      spatial_in_cycles[1].size() != frames * height)
    vtnr_tb_log::error($sformatf("%0d and %0d input lines seen, %0d expected",
                                 spatial_in_cycles[0].size(), spatial_in_cycles[1].size(),
                                 frames * height));
  foreach (spatial_in_cycles[1][i]) begin
    longint difference;
    if (i >= spatial_in_cycles[0].size()) break;
    difference = longint'(spatial_in_cycles[1][i]) - longint'(spatial_in_cycles[0][i]);
    if (difference < 0) difference = -difference;
    if (difference > input_lost) input_lost = difference;
  end

  // output line y with the filter against line y + 2 without it
  for (int f = 0; f < frames; f++) begin
    for (int y = 0; y + 2 < int'(height); y++) begin
      int     on = f * height + y;
      int     off = on + 2;
      longint delay;
      if (off >= spatial_out_cycles[0].size() || on >= spatial_out_cycles[1].size()) break;
      delay = longint'(spatial_out_cycles[1][on]) - longint'(spatial_out_cycles[0][off]);
      if (!measured || delay < delay_min) delay_min = delay;
      if (!measured || delay > delay_max) delay_max = delay;
      measured = 1'b1;
    end
  end
  if (!measured) vtnr_tb_log::error("no output line measured");
  ok = measured && input_lost == 0 && delay_max == delay_min;
  $display("%s", $sformatf(
           {
             "RESULT spatial_boundary %0dx%0d block %0d, %0d frames: %0d cycles lost at the ",
             "input, %0d at the output (filter delay %0d to %0d cycles after line y + 2) %s"
           },
           width, height, block16 ? 16 : 8, frames, input_lost, delay_max - delay_min, delay_min,
           delay_max, vtnr_tb_log::verdict(1'b1, ok)));
  if (input_lost != 0 || delay_max != delay_min)
    vtnr_tb_log::target_missed($sformatf(
                               {
                                 "config %s: equal-width frame boundaries cost %0d cycles at ",
                                 "the input and %0d at the output"
                               },
                               second.describe(), input_lost, delay_max - delay_min));
endtask

// ===========================================================================
// Speckle and edge figures
// ===========================================================================

// Filter settings of the figure tests, from the plusargs
function automatic void spatial_figure_settings(vtnr_tb_cfg set, int unsigned strength,
                                                int unsigned threshold, int unsigned gain);
  void'($value$plusargs("strength=%d", strength));
  void'($value$plusargs("threshold=%d", threshold));
  void'($value$plusargs("gain=%d", gain));
  spatial_settings(set, 1'b1, strength, threshold, gain);
endfunction

// Runs the phantom's frames once per set and keeps the output and the
// model's frames.
task automatic spatial_phantom_runs(pix_array_t images[$], int width, int height,
                                    vtnr_tb_cfg sets[$]);
  sink.kept.delete();
  sink.keep = 1'b1;
  scoreboard.kept.delete();
  scoreboard.keep = 1'b1;
  foreach (sets[s]) begin
    cfg = sets[s];
    wait_source_idle();
    program_set(sets[s]);
    apb.write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT | CTRL_FLUSH);
    vtnr_tb_log::info($sformatf("commit %s with FLUSH", sets[s].describe()));
    foreach (images[f]) begin
      int where;
      source.push(vtnr_scene::build(images[f], width, height, SHAPE_NORMAL, where));
    end
  end
  wait_source_idle();
  monitor.end_of_input();
  while (sink.kept.size() < sets.size() * images.size() * width * height ||
         scoreboard.kept.size() < sets.size() * images.size()) @(posedge clk);
  sink.keep = 1'b0;
  scoreboard.keep = 1'b0;
endtask

function automatic pix_array_t spatial_output(int unsigned frame, int width, int height);
  pix_array_t image = new[width * height];
  foreach (image[i]) image[i] = sink.kept[frame*width*height+i].data;
  return image;
endfunction

// Standard deviation per region over the pixels whose 5x5 window lies in
// one region, averaged over the frames, with the regions of speckle_motion.
function automatic void spatial_region_deviation(pix_array_t images[$], int width, int height,
                                                 output real deviation[3]);
  foreach (deviation[r]) deviation[r] = 0.0;
  foreach (images[f]) begin
    real sum   [3];
    real square[3];
    int  count [3];
    foreach (sum[r]) begin
      sum[r]    = 0.0;
      square[r] = 0.0;
      count[r]  = 0;
    end
    for (int y = 2; y < height - 2; y++)
    for (int x = 2; x < width - 2; x++) begin
      int region = phantom_region(x - f, y - f / 2, width, height);
      bit contained = 1'b1;
      for (int j = -2; j <= 2; j++)
      for (int i = -2; i <= 2; i++)
      if (phantom_region(x + i - f, y + j - f / 2, width, height) != region) contained = 1'b0;
      if (contained) begin
        real value = real'(images[f][y*width+x]);
        sum[region] += value;
        square[region] += value * value;
        count[region]++;
      end
    end
    foreach (sum[r]) begin
      real mean = (count[r] > 0) ? sum[r] / count[r] : 0.0;
      if (count[r] > 1) deviation[r] += $sqrt(square[r] / count[r] - mean * mean) / images.size();
    end
  end
endfunction

// The filter's input is the model's frame before the filter, which the
// block matches bit for bit in every other pixel of the test.
task automatic test_spatial_speckle();
  string       names[3] = '{"background", "disc", "box"};
  pix_array_t  images[$];
  vtnr_tb_cfg  sets[$];
  int          width;
  int          height;
  int          frames;
  int          depth;

  reset_block(10);
  if (!load_phantom("dv/tests/cases/speckle_motion.hex", width, height, frames, depth, images))
    return;
  // The reset settings of the filter, then the settings of the edge test
  // (THRESHOLD 32 at 8 bits, scaled to the depth, and GAIN 255), at both
  // block sizes
  for (int pass = 0; pass < 4; pass++) begin
    vtnr_tb_cfg set = spatial_set(width, height, 1, pass % 2 == 0, pass);
    set.depth_code   = (depth == 8) ? 0 : (depth == 10) ? 1 : (depth == 12) ? 2 : 3;
    set.excl_mult    = 48;
    set.cut_fraction = 128;
    set.penalty      = 0;
    if (pass < 2) spatial_settings(set, 1'b1, 256, 32, 64);
    else spatial_settings(set, 1'b1, 256, 32 << (depth - 8), 255);
    spatial_figure_settings(set, set.sp_strength, set.sp_threshold, set.sp_gain);
    sets.push_back(set);
  end
  spatial_phantom_runs(images, width, height, sets);

  foreach (sets[s]) begin
    pix_array_t filter_in[$];
    pix_array_t filter_out[$];
    pix_array_t expected[$];
    real        input_deviation [3];
    real        output_deviation[3];
    real        model_deviation [3];
    real        worst = 0.0;
    real        model_worst = 0.0;
    for (int f = 0; f < frames; f++) begin
      filter_in.push_back(scoreboard.kept[s*frames+f].blend_pix);
      filter_out.push_back(spatial_output(s * frames + f, width, height));
      expected.push_back(scoreboard.kept[s*frames+f].out_pix);
    end
    spatial_region_deviation(filter_in, width, height, input_deviation);
    spatial_region_deviation(filter_out, width, height, output_deviation);
    spatial_region_deviation(expected, width, height, model_deviation);
    foreach (names[r]) begin
      real ratio = (output_deviation[r] > 0.0) ? input_deviation[r] / output_deviation[r] : 0.0;
      real model_ratio = (model_deviation[r] > 0.0) ? input_deviation[r] / model_deviation[r] : 0.0;
      vtnr_tb_log::info($sformatf(
                        "block %0d, %s: deviation %.2f into the filter, %.2f out, ratio %.3f",
                        sets[s].block(), names[r], input_deviation[r], output_deviation[r], ratio));
      if (r == 0 || ratio < worst) worst = ratio;
      if (r == 0 || model_ratio < model_worst) model_worst = model_ratio;
    end
    vtnr_tb_log::info($sformatf(
                      "block %0d: the model's own output frames give a smallest ratio of %.3f",
                      sets[s].block(), model_worst));
    $display("%s", $sformatf(
             {
               "RESULT spatial_speckle %.3f limit 1.3 %s (block %0d, strength %0d threshold ",
               "%0d gain %0d, smallest ratio of the three regions, frames 0 to %0d)"
             },
             worst, vtnr_tb_log::verdict(1'b1, worst >= 1.3), sets[s].block(),
             sets[s].sp_strength, sets[s].sp_threshold, sets[s].sp_gain, frames - 1));
    if (worst < 1.3)
      vtnr_tb_log::target_missed($sformatf("spatial speckle reduction %.3f at block %0d below 1.3",
                                           worst, sets[s].block()));
  end
endtask

// 10% to 90% width of a vertical step, from the mean column profile over
// every line but the two at each border and every frame. The levels are the
// means of the columns more than six pixels from the step. The 10% and 90%
// crossings nearest to the 50% crossing are taken.
function automatic real spatial_level_crossing(real profile[], real level, int from, int step);
  for (int x = from; x + step >= 0 && x + step < profile.size(); x += step) begin
    real here = profile[x];
    real next = profile[x+step];
    if ((here - level) * (next - level) <= 0.0 && here != next)
      return x + step * (level - here) / (next - here);
  end
  return -1.0;
endfunction

function automatic real spatial_edge_width(pix_array_t images[$], int width, int height,
                                           int step);
  real profile[] = new[width];
  real low = 0.0;
  real high = 0.0;
  int  low_count = 0;
  int  high_count = 0;
  real middle;
  real lower;
  real upper;

  foreach (profile[x]) begin
    profile[x] = 0.0;
    foreach (images[f])
    for (int y = 2; y < height - 2; y++) profile[x] += real'(images[f][y*width+x]);
    profile[x] /= images.size() * (height - 4);
  end
  for (int x = 2; x < width - 2; x++) begin
    if (x < step - 6) begin
      low += profile[x];
      low_count++;
    end
    if (x > step + 5) begin
      high += profile[x];
      high_count++;
    end
  end
  low /= low_count;
  high /= high_count;

  middle = spatial_level_crossing(profile, (low + high) / 2.0, step - 6, 1);
  if (middle < 0.0) return -1.0;
  lower = spatial_level_crossing(profile, low + 0.1 * (high - low), int'($floor(middle)) + 1, -1);
  upper = spatial_level_crossing(profile, low + 0.9 * (high - low), int'($floor(middle)), 1);
  if (lower < 0.0 || upper < 0.0) return -1.0;
  return upper - lower;
endfunction

task automatic test_spatial_edge();
  string      path = "dv/tests/cases/edge_speckle8.hex";
  pix_array_t images[$];
  vtnr_tb_cfg sets[$];
  int         width;
  int         height;
  int         frames;
  int         depth;

  void'($value$plusargs("phantom=%s", path));
  reset_block(10);
  if (!load_phantom(path, width, height, frames, depth, images)) return;
  // THRESHOLD 32 and GAIN 255 judged against the limit, GAIN 0 expected to
  // widen the edge, then the reset settings and THRESHOLD 64 at GAIN 255
  // reported. The thresholds are given for 8 bits and scaled to the depth.
  for (int pass = 0; pass < 4; pass++) begin
    vtnr_tb_cfg  set = spatial_set(width, height, 0, 1'b1, pass);
    int unsigned threshold[4] = '{32, 32, 32, 64};
    int unsigned gain[4] = '{255, 0, 64, 255};
    set.depth_code   = (depth == 8) ? 0 : (depth == 10) ? 1 : (depth == 12) ? 2 : 3;
    set.excl_mult    = 48;
    set.cut_fraction = 128;
    set.penalty      = 0;
    spatial_settings(set, 1'b1, 256, threshold[pass] << (depth - 8), gain[pass]);
    if (pass == 0) spatial_figure_settings(set, set.sp_strength, set.sp_threshold, set.sp_gain);
    sets.push_back(set);
  end
  spatial_phantom_runs(images, width, height, sets);

  foreach (sets[s]) begin
    pix_array_t filter_in[$];
    pix_array_t filter_out[$];
    pix_array_t expected[$];
    real        width_in;
    real        width_out;
    bit         measured;
    bit         ok;
    for (int f = 0; f < frames; f++) begin
      filter_in.push_back(scoreboard.kept[s*frames+f].blend_pix);
      filter_out.push_back(spatial_output(s * frames + f, width, height));
      expected.push_back(scoreboard.kept[s*frames+f].out_pix);
    end
    width_in  = spatial_edge_width(filter_in, width, height, width / 2);
    width_out = spatial_edge_width(filter_out, width, height, width / 2);
    vtnr_tb_log::info($sformatf(
                      "gain %0d: the model's own output frames give an edge width of %.2f",
                      sets[s].sp_gain, spatial_edge_width(expected, width, height, width / 2)));
    measured = width_in >= 0.0 && width_out >= 0.0;
    case (s)
      0:       ok = measured && width_out - width_in <= 1.0;
      1:       ok = measured && width_out - width_in > 1.0;
      default: ok = measured;
    endcase
    $display("%s", $sformatf(
             {
               "RESULT spatial_edge %.2f pixels wider, %.2f into the filter, %.2f out, ",
               "%s %s (strength %0d threshold %0d gain %0d, %s)"
             },
             width_out - width_in, width_in, width_out,
             (s == 0) ? "limit 1.0" : (s == 1) ? "more than 1.0 expected" : "reported",
             vtnr_tb_log::verdict(s < 2, ok), sets[s].sp_strength, sets[s].sp_threshold,
             sets[s].sp_gain, path));
    if (!ok && s < 2)
      vtnr_tb_log::target_missed($sformatf(
                                 "edge width %.2f into the filter and %.2f out at gain %0d",
                                 width_in, width_out, sets[s].sp_gain));
    else if (!ok)
      vtnr_tb_log::error($sformatf("edge width not measured at gain %0d", sets[s].sp_gain));
  end
endtask

// ===========================================================================
// Dispatch
// ===========================================================================

task automatic run_spatial_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "spatial_uniform":  test_spatial_uniform();
    "spatial_equal":    test_spatial_equal();
    "spatial_edges":    test_spatial_patterns(PATTERN_STEP);
    "spatial_lines":    test_spatial_patterns(PATTERN_LINE);
    "spatial_changes":  test_spatial_changes();
    "spatial_sink":     test_spatial_sink();
    "spatial_reset":    test_spatial_reset();
    "spatial_boundary": test_spatial_boundary();
    "spatial_speckle":  test_spatial_speckle();
    "spatial_edge":     test_spatial_edge();
    default:            known = 1'b0;
  endcase
endtask
