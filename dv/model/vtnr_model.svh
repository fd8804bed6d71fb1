// =============================================================================
// vtnr_model.svh : transaction-level reference model of the block
// =============================================================================

class vtnr_model;

  // ===========================================================================
  // Build options
  // ===========================================================================

  bit          estimators_present        = 1'b0;
  bit          stats_present             = 1'b0;
  // Cleared to compare with a build whose coarse search has no level
  // compensation, so that its other differences can be told apart.
  bit          coarse_level_present      = 1'b1;
  // A tile poisoned by a failed slot carries no read response, so by default
  // it excludes its reference without setting READ_ERR.
  bit          slot_poison_sets_read_err = 1'b0;
  int unsigned max_width                 = 4096;
  int unsigned max_height                = 4096;

  // beats pushed that the block must not have accepted
  int unsigned unexpected_beats;

  // frames begun with an angle error since the last reset
  int unsigned angle_errors;

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  localparam int NUM_SLOTS = 6;
  localparam int NUM_REFS = 4;
  localparam int HISTORY_MAX = 4;
  localparam int BEAT_BYTES = 32;
  localparam int PAGE_BYTES = 4096;
  localparam int FIELD_BYTES = 16;
  localparam int TILE_LINES = 8;
  localparam int STRIP_PIXELS = 16;
  localparam int WINDOW_SIDE_MAX = 16 + 2 * 16 + 1;
  localparam int WINDOW_WORDS = WINDOW_SIDE_MAX * WINDOW_SIDE_MAX;
  localparam int unsigned SAD_LIMIT = 24'hFF_FFFF;  // compensated SADs saturate here

  localparam int EV_FRAME_DONE = 0;
  localparam int EV_SCENE_CUT = 1;
  localparam int EV_LENGTH_ERR = 2;
  localparam int EV_READ_ERR = 3;
  localparam int EV_WRITE_ERR = 4;
  localparam int EV_CONFIG_ERR = 5;
  localparam int EV_STATS_READY = 6;
  localparam int EV_ANGLE_ERR = 7;

  // read failure causes, ordered so that a range failure wins
  localparam byte FAIL_NONE = 0;
  localparam byte FAIL_SLOT = 1;
  localparam byte FAIL_RANGE = 2;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int              resp;
  } err_range_t;

  typedef struct {
    int unsigned     width;
    int unsigned     height;
    int unsigned     block;
    int unsigned     block_log2;
    int unsigned     strips;
    int unsigned     height_pad;
    int unsigned     blocks_x;
    int unsigned     blocks_y;
    int unsigned     dec_width;
    int unsigned     dec_height;
    int unsigned     dec_stride;
    int unsigned     tile_rows;
    longint unsigned frame_pages;
    longint unsigned dec_pages;
    longint unsigned field_pages;
    longint unsigned slot_size;
  } geom_t;

  // one pixel of the spatial filter
  typedef struct {
    int unsigned value;
    int          direction;
    int unsigned contrast;
    int unsigned weight;
  } spatial_t;

  // inclusive pixel rectangle, empty when x0 > x1 or y0 > y1
  typedef struct {
    int x0;
    int x1;
    int y0;
    int y1;
  } rect_t;

  typedef enum {
    IN_IDLE,
    IN_LINE,
    IN_TAIL,
    IN_AFTER,
    IN_HELD
  } input_state_e;

  // ===========================================================================
  // Registers and requests
  // ===========================================================================

  protected vtnr_model_cfg   live;
  protected vtnr_model_cfg   committed;
  protected bit              enable;
  protected bit              commit_req;
  protected bit              flush_req;
  protected bit              commit_refused;
  protected int unsigned     frame_count;

  protected err_range_t      read_errors       [        $];
  protected err_range_t      write_errors      [        $];

  // ===========================================================================
  // History and slots
  // ===========================================================================

  protected vtnr_model_frame history           [        $];
  protected bit              slot_failed       [NUM_SLOTS];
  protected int unsigned     slot_fail_row     [NUM_SLOTS];
  protected vtnr_model_frame last_frame;
  protected vtnr_model_frame frame_before_last;

  // ===========================================================================
  // Input state
  // ===========================================================================

  protected input_state_e    in_state;
  protected vtnr_model_frame cur;
  protected vtnr_model_frame cur_refs          [ NUM_REFS];
  protected bit              cur_prev_cut;
  protected bit              cur_done;
  protected int unsigned     line_y;
  protected int unsigned     pixel_x;
  protected int unsigned     depth_mask;
  protected vtnr_model_frame done_q            [        $];
  protected int unsigned     held_data;
  protected bit              held_last;
  protected int unsigned     held_steer;

  // ===========================================================================
  // Read state of the frame being filtered
  // ===========================================================================

  protected byte             tile_fail         [ NUM_REFS] [];
  protected bit              ref_failed        [ NUM_REFS];

  // matching windows of the current block
  protected int              window            [ NUM_REFS] [WINDOW_WORDS];
  protected int              block_pix         [      256];
  protected int              window_x0;
  protected int              window_y0;
  protected int              window_side;

  // level offset of each reference for the current block, zero at K = 1
  protected int              comp_off          [ NUM_REFS];

  // v1 of the nearest block to the left in the row whose v1 was not lost
  protected bit              row_v1_valid;
  protected int              row_v1_x;
  protected int              row_v1_y;

  // ===========================================================================
  // Public interface
  // ===========================================================================

  function new();
    read_errors.delete();
    write_errors.delete();
    reset();
  endfunction

  function void reset();
    live           = new();
    committed      = null;
    enable         = 1'b0;
    commit_req     = 1'b0;
    flush_req      = 1'b0;
    commit_refused = 1'b0;
    frame_count    = 0;
    angle_errors   = 0;
    history.delete();
    foreach (slot_failed[s]) begin
      slot_failed[s]   = 1'b0;
      slot_fail_row[s] = 0;
    end
    last_frame        = null;
    frame_before_last = null;
    in_state          = IN_IDLE;
    cur               = null;
    cur_done          = 1'b0;
    foreach (cur_refs[k]) cur_refs[k] = null;
    line_y  = 0;
    pixel_x = 0;
    done_q.delete();
  endfunction

  function void write_live(vtnr_model_cfg cfg);
    live = cfg.copy();

    // keep what the register fields can hold
    live.width &= 32'h1FFF;
    live.height &= 32'h1FFF;
    live.depth_code &= 32'h3;
    live.search_range &= 32'h1F;
    live.hist_depth &= 32'h7;
    live.excl_mult &= 32'hFF;
    live.cut_fraction &= 32'hFF;
    live.penalty &= 32'hFF;
    live.weight &= 32'h1FF;
    live.sp_strength &= 32'h1FF;
    live.sp_threshold &= 32'hFFFF;
    live.sp_gain &= 32'hFF;
    live.angles &= 32'h7;
    foreach (live.slot_base[s]) live.slot_base[s] &= 64'hFF_FFFF_F000;
  endfunction

  function void write_commit();
    commit_req = 1'b1;
  endfunction

  function void write_flush();
    flush_req = 1'b1;
  endfunction

  function void write_enable(bit en);
    enable = en;
  endfunction

  function void add_read_error(longint unsigned lo, longint unsigned hi, int resp);
    err_range_t range;
    range.lo   = lo;
    range.hi   = hi;
    range.resp = resp;
    read_errors.push_back(range);
  endfunction

  function void add_write_error(longint unsigned lo, longint unsigned hi, int resp);
    err_range_t range;
    range.lo   = lo;
    range.hi   = hi;
    range.resp = resp;
    write_errors.push_back(range);
  endfunction

  function void clear_errors();
    read_errors.delete();
    write_errors.delete();
  endfunction

  // The steering index is taken from the start-of-frame beat only.
  function void push_beat(shortint unsigned data, bit user, bit last, int unsigned steer = 0);
    // the held frame has begun by the time the block takes another beat
    if (in_state == IN_HELD) begin
      start_held_frame();
      if (in_state == IN_HELD) begin
        note_unexpected("beat while a TUSER beat waits for a committed set");
        return;
      end
    end

    case (in_state)
      IN_IDLE, IN_AFTER: begin
        if (user) begin
          start_frame(data, last, 1'b0, steer);
        end else begin
          if (!enable || !(commit_req || committed != null)) note_unexpected("beat between frames");
          if (in_state == IN_AFTER && last_frame != null) begin
            last_frame.extra_lines = 1'b1;
            last_frame.events[EV_LENGTH_ERR] = 1'b1;
          end
        end
      end

      IN_LINE: begin
        // TUSER before the last pixel fills the frame, and the beat is held
        if (user) begin
          cur.malformed = 1'b1;
          close_frame();
          held_data = data;
          held_last = last;
          held_steer = steer;
          in_state  = IN_HELD;
        end else begin
          store_pixel(data);
          if (last) begin
            if (pixel_x < cur.cfg.width) cur.malformed = 1'b1;
            end_line();
          end else if (pixel_x == cur.cfg.width) begin
            in_state = IN_TAIL;
            if (line_y == cur.cfg.height - 1) close_frame();
          end
        end
      end

      // the line already holds every pixel, so this beat is dropped, TUSER too
      IN_TAIL: begin
        mark_malformed();
        if (last) end_line();
      end

      default: ;
    endcase
  endfunction

  function void end_of_input();
    if (cur != null && !cur_done && in_state == IN_TAIL && line_y == cur.cfg.height - 1)
      close_frame();
    if (in_state == IN_HELD && enable && (committed != null || commit_req)) start_held_frame();
  endfunction

  // The block takes the start-of-frame steps for a held TUSER beat once it has
  // filled the cut frame, and no port shows that cycle. The model takes them
  // when this is called, or else just before the next accepted beat or at the
  // end of input, so a register write made between the block's steps and that
  // point is wrongly counted as made before them.
  function void start_held_frame();
    if (in_state != IN_HELD) return;
    start_frame(shortint'(held_data), held_last, 1'b1, held_steer);
  endfunction

  function bit pop_frame(output vtnr_model_frame f);
    if (done_q.size() == 0) begin
      f = null;
      return 1'b0;
    end
    f = done_q.pop_front();
    return 1'b1;
  endfunction

  function bit last_commit_refused();
    return commit_refused;
  endfunction

  function int unsigned frames_begun();
    return frame_count;
  endfunction

  function int unsigned history_length();
    return history.size();
  endfunction

  // ===========================================================================
  // Arithmetic usable on its own
  // ===========================================================================

  static function geom_t geom_of(vtnr_model_cfg cfg);
    geom_t           g;
    longint unsigned frame_bytes;
    longint unsigned dec_bytes;
    longint unsigned field_bytes;

    g.width       = cfg.width;
    g.height      = cfg.height;
    g.block       = cfg.block16 ? 16 : 8;
    g.block_log2  = cfg.block16 ? 4 : 3;
    g.strips      = (cfg.width + 15) / 16;
    g.height_pad  = (cfg.height + 15) / 16 * 16;
    g.blocks_x    = (cfg.width + g.block - 1) / g.block;
    g.blocks_y    = (cfg.height + g.block - 1) / g.block;
    g.dec_width   = (cfg.width + 3) / 4;
    g.dec_height  = (cfg.height + 3) / 4;
    g.dec_stride  = (g.dec_width + 15) / 16;
    g.tile_rows   = g.height_pad / TILE_LINES;

    frame_bytes   = longint'(g.strips) * g.height_pad * BEAT_BYTES;
    dec_bytes     = longint'(g.dec_height) * g.dec_stride * BEAT_BYTES;
    field_bytes   = longint'(g.blocks_x) * g.blocks_y * 16;
    g.frame_pages = (frame_bytes + PAGE_BYTES - 1) / PAGE_BYTES;
    g.dec_pages   = (dec_bytes + PAGE_BYTES - 1) / PAGE_BYTES;
    g.field_pages = (field_bytes + PAGE_BYTES - 1) / PAGE_BYTES;
    g.slot_size   = (g.frame_pages + g.dec_pages + g.field_pages) * PAGE_BYTES;
    return g;
  endfunction

  static function int unsigned mask_of(int unsigned depth_code);
    case (depth_code)
      0:       return 32'h00FF;
      1:       return 32'h03FF;
      2:       return 32'h0FFF;
      default: return 32'hFFFF;
    endcase
  endfunction

  static function int unsigned depth_bits(int unsigned depth_code);
    case (depth_code)
      0:       return 8;
      1:       return 10;
      2:       return 12;
      default: return 16;
    endcase
  endfunction

  static function int unsigned median_of(int unsigned cur, int unsigned cand[4], bit [3:0] valid);
    int unsigned values   [5];
    int unsigned count;
    int unsigned value;
    int          position;

    values[0] = cur;
    count     = 1;
    for (int k = 0; k < 4; k++) begin
      if (!valid[k]) continue;
      value    = cand[k];
      position = int'(count) - 1;
      while (position >= 0 && values[position] > value) begin
        values[position+1] = values[position];
        position--;
      end
      values[position+1] = value;
      count++;
    end

    if (count[0]) return values[(count-1)/2];
    return (values[count/2-1] + values[count/2] + 1) >> 1;
  endfunction

  static function int unsigned mean_of(int unsigned cur, int unsigned cand[4], bit [3:0] valid);
    longint unsigned sum = cur;
    longint unsigned count = 1;

    for (int k = 0; k < 4; k++) begin
      if (!valid[k]) continue;
      sum += cand[k];
      count++;
    end
    return int'((2 * sum + count) / (2 * count));
  endfunction

  static function int unsigned blend_of(int unsigned median, int unsigned cur, int unsigned weight);
    return (weight * median + (256 - weight) * cur + 128) >> 8;
  endfunction

  static function int unsigned pix_clamped(vtnr_model_frame f, int x, int y);
    int width = int'(f.cfg.width);
    int height = int'(f.cfg.height);
    int xc = x < 0 ? 0 : (x >= width ? width - 1 : x);
    int yc = y < 0 ? 0 : (y >= height ? height - 1 : y);
    return f.stored_pix[yc*width+xc];
  endfunction

  // bilinear candidate of the warp, 0 when a weighted sample lies outside
  static function bit warp_of(vtnr_model_frame ref_frame, int x, int y, int vx, int vy,
                              output int unsigned value);
    int ix = x + (vx >>> 2);
    int iy = y + (vy >>> 2);
    int fx = vx & 3;
    int fy = vy & 3;
    int xe = ix + (fx != 0 ? 1 : 0);
    int ye = iy + (fy != 0 ? 1 : 0);

    value = 0;
    if (ix < 0 || iy < 0 || xe >= int'(ref_frame.cfg.width) || ye >= int'(ref_frame.cfg.height))
      return 1'b0;
    value = interp_clamped(ref_frame, ix, iy, fx, fy);
    return 1'b1;
  endfunction

  // warp formula with every sample clamped into the frame, as used for matching
  static function int unsigned interp_clamped(vtnr_model_frame ref_frame, int ix, int iy, int fx,
                                              int fy);
    int unsigned a;
    int unsigned b;
    int unsigned c;
    int unsigned d;

    a = pix_clamped(ref_frame, ix, iy);
    if (fx == 0 && fy == 0) return a;
    b = pix_clamped(ref_frame, ix + 1, iy);
    c = pix_clamped(ref_frame, ix, iy + 1);
    d = pix_clamped(ref_frame, ix + 1, iy + 1);
    return ((4 - fx) * (4 - fy) * a + fx * (4 - fy) * b + (4 - fx) * fy * c + fx * fy * d + 8) >> 4;
  endfunction

  // ===========================================================================
  // Spatial filter
  // ===========================================================================

  static function int unsigned spatial_sample(ref shortint unsigned q[], input int width,
                                              input int height, input int x, input int y);
    return q[clamp(y, 0, height - 1)*width+clamp(x, 0, width - 1)];
  endfunction

  // Direction 0 is horizontal, 1 the rising diagonal, 2 vertical and 3 the
  // falling diagonal. Negative values are floored by the arithmetic shifts.
  static function spatial_t spatial_pixel(ref shortint unsigned q[], input int width,
                                          input int height, input int x, input int y,
                                          input int unsigned strength,
                                          input int unsigned threshold, input int unsigned gain);
    spatial_t   result;
    int         step_x        [4] = '{1, 1, 0, 1};
    int         step_y        [4] = '{0, -1, 1, 1};
    int         binomial      [5] = '{1, 4, 6, 4, 1};
    int         taps          [5];
    int         activity      [4];
    int         line_mean     [4];
    int         iso_sum;
    int         iso_mean;
    int         least;
    int         most;
    int         excess;
    int         shaped;
    int         centre;

    // activities and directional means
    for (int d = 0; d < 4; d++) begin
      for (int n = -2; n <= 2; n++)
        taps[n+2] = spatial_sample(q, width, height, x + n * step_x[d], y + n * step_y[d]);
      activity[d] = 0;
      for (int n = 0; n < 4; n++)
        activity[d] += taps[n+1] > taps[n] ? taps[n+1] - taps[n] : taps[n] - taps[n+1];
      line_mean[d] = (taps[0] + 2 * taps[1] + 2 * taps[2] + 2 * taps[3] + taps[4] + 4) >>> 3;
    end

    // isotropic mean
    iso_sum = 0;
    for (int j = -2; j <= 2; j++)
      for (int i = -2; i <= 2; i++)
        iso_sum += binomial[i+2] * binomial[j+2] * spatial_sample(q, width, height, x + i, y + j);
    iso_mean = (iso_sum + 128) >>> 8;

    // direction and contrast, ties to the earlier direction
    result.direction = 0;
    least = activity[0];
    most = activity[0];
    for (int d = 1; d < 4; d++) begin
      if (activity[d] < least) begin
        least = activity[d];
        result.direction = d;
      end
      if (activity[d] > most) most = activity[d];
    end
    result.contrast = most - least;

    // edge weight
    excess = int'(result.contrast) - int'(threshold);
    if (excess < 0) excess = 0;
    if (excess > 4096) excess = 4096;
    result.weight = (excess * gain) >> 4;
    if (result.weight > 256) result.weight = 256;

    // shaped value and output
    shaped = line_mean[result.direction] - iso_mean;
    shaped = iso_mean + ((shaped * int'(result.weight) + 128) >>> 8);
    centre = spatial_sample(q, width, height, x, y);
    result.value = centre + (((shaped - centre) * int'(strength) + 128) >>> 8);
    return result;
  endfunction

  static function void spatial_frame(ref shortint unsigned q[], input int unsigned width,
                                     input int unsigned height, input int unsigned strength,
                                     input int unsigned threshold, input int unsigned gain,
                                     output shortint unsigned filtered[]);
    spatial_t result;

    filtered = new[width * height];
    for (int y = 0; y < int'(height); y++) begin
      for (int x = 0; x < int'(width); x++) begin
        result = spatial_pixel(q, width, height, x, y, strength, threshold, gain);
        filtered[y*width+x] = shortint'(result.value);
      end
    end
  endfunction

  // ===========================================================================
  // Start of frame
  // ===========================================================================

  // A held beat does not check ENABLE, because ENABLE can be cleared again
  // between the block's steps and the next beat.
  protected function void start_frame(shortint unsigned data, bit last, bit held = 1'b0,
                                      int unsigned steer = 0);
    vtnr_model_frame f;
    bit              config_err;
    bit              flush;
    int unsigned     list_length;
    int unsigned     angles;
    int unsigned     expected;

    if (!enable && !held) note_unexpected("start of frame while ENABLE is low");

    // commit check
    config_err = 1'b0;
    if (commit_req) begin
      commit_refused = !check_live(live);
      if (commit_refused) config_err = 1'b1;
      else committed = live.copy();
      commit_req = 1'b0;
    end

    // a held beat keeps waiting for a commit that passes
    if (committed == null) begin
      if (held) return;
      note_unexpected("start of frame without a committed set");
      in_state = IN_IDLE;
      return;
    end

    f                 = new();
    f.frame_num       = frame_count;
    f.slot            = frame_count % NUM_SLOTS;
    f.cfg             = committed.copy();
    f.stored_pix      = new[f.cfg.width * f.cfg.height];
    f.events          = '0;
    f.events_optional = '0;
    f.steer           = steer & 32'h7;
    if (config_err) f.events[EV_CONFIG_ERR] = 1'b1;
    frame_count++;

    // flush causes
    flush = flush_req;
    if (last_frame != null) begin
      if (last_frame.cfg.width != f.cfg.width || last_frame.cfg.height != f.cfg.height ||
          last_frame.cfg.depth_code != f.cfg.depth_code || last_frame.cfg.block16 != f.cfg.block16)
        flush = 1'b1;
      if (last_frame.cfg.slot_base != f.cfg.slot_base) flush = 1'b1;
      if (last_frame.cfg.angles != f.cfg.angles) flush = 1'b1;
      if (last_frame.malformed || last_frame.extra_lines) flush = 1'b1;
    end
    flush_req = 1'b0;
    if (flush) history.delete();
    f.flushed_before = flush;

    // frames older than a scene cut two frames back leave the list
    if (frame_before_last != null && frame_before_last.scene_cut) begin
      while (history.size() > 0 && history[$].frame_num < frame_before_last.frame_num) begin
        void'(history.pop_back());
      end
    end

    // angle sequence
    angles = f.cfg.angles;
    if (angles >= 2) begin
      if (f.steer >= angles) begin
        f.angle_err = 1'b1;
        f.angle_out = 1'b1;
      end else if (history.size() > 0) begin
        expected = (history[0].steer + f.frame_num - history[0].frame_num) % angles;
        if (f.steer != expected) f.angle_err = 1'b1;
      end
      if (f.angle_err) begin
        angle_errors++;
        history.delete();
        f.flushed_before = 1'b1;
      end
    end

    // references
    list_length = history.size();
    f.num_refs  = f.cfg.hist_depth - 1 < list_length ? f.cfg.hist_depth - 1 : list_length;
    if (angles >= 2) begin
      f.num_refs = 0;
      foreach (history[k])
      if (f.frame_num - history[k].frame_num <= angles - 1) f.num_refs = k + 1;
    end
    for (int k = 0; k < NUM_REFS; k++) begin
      cur_refs[k]    = k < int'(f.num_refs) ? history[k] : null;
      f.ref_frame[k] = k < int'(f.num_refs) ? history[k].frame_num : 0;
    end
    cur_prev_cut = last_frame != null && last_frame.scene_cut &&
                   last_frame.frame_num + 1 == f.frame_num;

    // the slot is written by this frame from now on
    slot_failed[f.slot] = 1'b0;
    slot_fail_row[f.slot] = 0;

    frame_before_last = last_frame;
    last_frame = f;
    cur = f;
    cur_done = 1'b0;
    depth_mask = mask_of(f.cfg.depth_code);
    line_y = 0;
    pixel_x = 0;
    in_state = IN_LINE;

    store_pixel(data);
    if (last) begin
      if (pixel_x < cur.cfg.width) cur.malformed = 1'b1;
      end_line();
    end
  endfunction

  protected function bit check_live(vtnr_model_cfg cfg);
    geom_t g;
    int    limit_w = max_width < 4096 ? max_width : 4096;
    int    limit_h = max_height < 4096 ? max_height : 4096;

    if (cfg.width < 64 || cfg.width > limit_w) return 1'b0;
    if (cfg.height < 64 || cfg.height > limit_h) return 1'b0;
    if (cfg.search_range < 4 || cfg.search_range > 16) return 1'b0;
    if (cfg.hist_depth < 1 || cfg.hist_depth > 5) return 1'b0;
    if (cfg.angles < 1 || cfg.angles > 5) return 1'b0;
    if (cfg.weight > 256) return 1'b0;
    if (cfg.sp_strength > 256) return 1'b0;

    g = geom_of(cfg);
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (cfg.slot_base[i] + g.slot_size > 64'h100_0000_0000) return 1'b0;
      for (int j = i + 1; j < NUM_SLOTS; j++) begin
        if (cfg.slot_base[i] < cfg.slot_base[j] + g.slot_size &&
            cfg.slot_base[j] < cfg.slot_base[i] + g.slot_size)
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Frame shape
  // ===========================================================================

  protected function void store_pixel(shortint unsigned data);
    cur.stored_pix[line_y*cur.cfg.width+pixel_x] = shortint'(int'(data) & depth_mask);
    pixel_x++;
  endfunction

  protected function void end_line();
    line_y++;
    pixel_x = 0;
    if (line_y >= cur.cfg.height) begin
      if (!cur_done) close_frame();
      in_state = IN_AFTER;
    end else begin
      in_state = IN_LINE;
    end
  endfunction

  protected function void mark_malformed();
    cur.malformed = 1'b1;
    cur.events[EV_LENGTH_ERR] = 1'b1;
    // a frame that is already in the list is flushed at the next start anyway
  endfunction

  // Every pixel not received keeps its zero fill, so closing only runs the frame.
  protected function void close_frame();
    if (cur_done) return;
    cur_done = 1'b1;
    if (cur.malformed) cur.events[EV_LENGTH_ERR] = 1'b1;
    process_frame(cur);
    done_q.push_back(cur);
    if (!cur.malformed && !cur.angle_out) begin
      history.push_front(cur);
      if (history.size() > HISTORY_MAX) void'(history.pop_back());
    end
  endfunction

  protected function void note_unexpected(string what);
    unexpected_beats++;
    $display("MODEL: %s (frame count %0d)", what, frame_count);
  endfunction

  // ===========================================================================
  // Frame processing
  // ===========================================================================

  protected function void process_frame(vtnr_model_frame f);
    geom_t g = geom_of(f.cfg);
    compute_dec(f, g);
    apply_write_errors(f, g);
    filter_frame(f, g);
    f.blend_pix = f.out_pix;
    if (f.cfg.sp_enable)
      spatial_frame(f.blend_pix, g.width, g.height, f.cfg.sp_strength, f.cfg.sp_threshold,
                    f.cfg.sp_gain, f.out_pix);
    f.events[EV_FRAME_DONE] = 1'b1;
  endfunction

  protected function void compute_dec(vtnr_model_frame f, geom_t g);
    int unsigned sum;
    int          row_at;

    f.dec = new[g.dec_width * g.dec_height];
    for (int yd = 0; yd < int'(g.dec_height); yd++) begin
      for (int xd = 0; xd < int'(g.dec_width); xd++) begin
        sum = 8;
        for (int j = 0; j < 4; j++) begin
          row_at = clamp(4 * yd + j, 0, int'(g.height) - 1) * int'(g.width);
          for (int i = 0; i < 4; i++) sum += f.stored_pix[row_at+clamp(4*xd+i, 0, int'(g.width)-1)];
        end
        f.dec[yd*g.dec_width+xd] = shortint'(sum >> 4);
      end
    end
  endfunction

  // ===========================================================================
  // Write errors
  // ===========================================================================

  // Every 32-byte beat the frame writes is checked, and a failed beat fails
  // its block row. A field beat holding the entries of two rows is charged
  // to the lower row number.
  protected function void apply_write_errors(vtnr_model_frame f, geom_t g);
    longint unsigned base = f.cfg.slot_base[f.slot];
    longint unsigned dec_base = base + g.frame_pages * PAGE_BYTES;
    longint unsigned field_base = dec_base + g.dec_pages * PAGE_BYTES;
    longint unsigned frame_beats = longint'(g.strips) * g.height_pad;
    longint unsigned dec_beats = longint'(g.dec_height) * g.dec_stride;
    longint unsigned field_entries = longint'(g.blocks_x) * g.blocks_y;
    longint unsigned field_beats = (field_entries + 1) / 2;
    longint unsigned first;
    longint unsigned stop;
    int unsigned     rows_lines = g.blocks_y * g.block;
    int unsigned     fail_row = 32'hFFFF_FFFF;
    int unsigned     line;
    int unsigned     row;

    foreach (write_errors[e]) begin
      // frame region
      if (beat_span(base, frame_beats, write_errors[e], first, stop)) begin
        for (longint unsigned i = first; i < stop; i++) begin
          line = int'(i % g.height_pad);
          if (line >= rows_lines) continue;
          row = line / g.block;
          if (row < fail_row) fail_row = row;
        end
      end

      // decimated region
      if (beat_span(dec_base, dec_beats, write_errors[e], first, stop)) begin
        for (longint unsigned i = first; i < stop; i++) begin
          row = int'(4 * (i / g.dec_stride)) / g.block;
          if (row < fail_row) fail_row = row;
        end
      end

      // field region
      if (beat_span(field_base, field_beats, write_errors[e], first, stop)) begin
        for (longint unsigned i = first; i < stop; i++) begin
          row = int'((2 * i) / g.blocks_x);
          if (row < fail_row) fail_row = row;
        end
      end
    end

    if (fail_row != 32'hFFFF_FFFF) begin
      f.write_failed         = 1'b1;
      f.write_fail_row       = fail_row;
      f.events[EV_WRITE_ERR] = 1'b1;
      slot_failed[f.slot]    = 1'b1;
      slot_fail_row[f.slot]  = fail_row;
    end
  endfunction

  // beats [first, stop) of a region of count beats at base that meet a range
  protected function bit beat_span(longint unsigned base, longint unsigned count, err_range_t range,
                                   output longint unsigned first, output longint unsigned stop);
    longint unsigned region_end = base + count * BEAT_BYTES;
    longint unsigned lo;
    longint unsigned hi;

    first = 0;
    stop  = 0;
    if (range.hi <= base || range.lo >= region_end || range.lo >= range.hi) return 1'b0;
    lo    = range.lo > base ? range.lo : base;
    hi    = range.hi < region_end ? range.hi : region_end;
    first = (lo - base) / BEAT_BYTES;
    stop  = (hi - base + BEAT_BYTES - 1) / BEAT_BYTES;
    return 1'b1;
  endfunction

  protected function bit range_hit(longint unsigned lo, longint unsigned hi);
    foreach (read_errors[e]) begin
      if (read_errors[e].lo < hi && lo < read_errors[e].hi && read_errors[e].lo < read_errors[e].hi)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Read failures of one reference
  // ===========================================================================

  // failure cause of every 16x8 tile of a reference frame, strip-major
  protected function void tile_failures(int k, vtnr_model_frame ref_frame, geom_t g);
    longint unsigned base = ref_frame.cfg.slot_base[ref_frame.slot];
    longint unsigned addr;
    int unsigned     rows_of_tile;

    tile_fail[k] = new[g.strips * g.tile_rows];
    for (int s = 0; s < int'(g.strips); s++) begin
      for (int t = 0; t < int'(g.tile_rows); t++) begin
        addr = base + (longint'(s) * g.height_pad + TILE_LINES * t) * BEAT_BYTES;
        rows_of_tile = (TILE_LINES * t) / g.block;
        if (range_hit(addr, addr + TILE_LINES * BEAT_BYTES))
          tile_fail[k][s*g.tile_rows+t] = FAIL_RANGE;
        else if (slot_failed[ref_frame.slot] && rows_of_tile >= slot_fail_row[ref_frame.slot])
          tile_fail[k][s*g.tile_rows+t] = FAIL_SLOT;
        else tile_fail[k][s*g.tile_rows+t] = FAIL_NONE;
      end
    end
  endfunction

  // worst failure over the tiles that hold a rectangle, clipped to the frame
  protected function byte rect_failure(int k, rect_t r, geom_t g);
    byte worst = FAIL_NONE;
    int  x0 = r.x0 < 0 ? 0 : r.x0;
    int  y0 = r.y0 < 0 ? 0 : r.y0;
    int  x1 = r.x1 >= int'(g.width) ? int'(g.width) - 1 : r.x1;
    int  y1 = r.y1 >= int'(g.height) ? int'(g.height) - 1 : r.y1;

    if (x0 > x1 || y0 > y1) return FAIL_NONE;
    for (int s = x0 / STRIP_PIXELS; s <= x1 / STRIP_PIXELS; s++)
    for (int t = y0 / TILE_LINES; t <= y1 / TILE_LINES; t++)
    if (tile_fail[k][s*g.tile_rows+t] > worst) worst = tile_fail[k][s*g.tile_rows+t];
    return worst;
  endfunction

  // samples with a non-zero weight for every block pixel inside the frame
  protected function rect_t warp_source(rect_t block_rect, int vx, int vy);
    rect_t r;
    r.x0 = block_rect.x0 + (vx >>> 2);
    r.x1 = block_rect.x1 + (vx >>> 2) + ((vx & 3) != 0 ? 1 : 0);
    r.y0 = block_rect.y0 + (vy >>> 2);
    r.y1 = block_rect.y1 + (vy >>> 2) + ((vy & 3) != 0 ? 1 : 0);
    return r;
  endfunction

  // rectangle with each coordinate clamped into the frame, never empty
  protected function rect_t clamped_rect(int x0, int x1, int y0, int y1, geom_t g);
    rect_t r;
    r.x0 = clamp(x0, 0, int'(g.width) - 1);
    r.x1 = clamp(x1, 0, int'(g.width) - 1);
    r.y0 = clamp(y0, 0, int'(g.height) - 1);
    r.y1 = clamp(y1, 0, int'(g.height) - 1);
    return r;
  endfunction

  // Sticky exclusion of reference index k from block b on. READ_ERR is only
  // optional for references 2 to 4 after a cut, which need not be read at all.
  protected function void charge(vtnr_model_frame f, int k, byte cause, int b);
    if (k >= int'(f.num_refs) || ref_failed[k] || cause == FAIL_NONE) return;
    ref_failed[k]        = 1'b1;
    f.read_failed[k]     = 1'b1;
    f.read_fail_block[k] = b;
    if (cause == FAIL_RANGE || slot_poison_sets_read_err) begin
      if (k >= 1 && cur_prev_cut) f.events_optional[EV_READ_ERR] = 1'b1;
      else f.events[EV_READ_ERR] = 1'b1;
    end
  endfunction

  static function int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // ===========================================================================
  // Block chain and pixel path
  // ===========================================================================

  protected function void filter_frame(vtnr_model_frame f, geom_t g);
    int                    block = int'(g.block);
    int                    width = int'(g.width);
    int                    height = int'(g.height);
    int                    blocks = int'(g.blocks_x * g.blocks_y);
    rect_t                 block_rect;
    bit                    band_poisoned;
    bit              [3:0] avail;
    bit              [3:0] sad_excl;
    bit              [3:0] keep;
    int                    vec_x                                  [NUM_REFS];
    int                    vec_y                                  [NUM_REFS];
    int unsigned           sad                                    [NUM_REFS];
    bit              [3:0] sad_ok;
    int                    coarse_x;
    int                    coarse_y;
    int unsigned           dev;
    int unsigned           mean;
    int                    row_at;
    longint unsigned       sum;
    int unsigned           cand                                   [       4];
    bit              [3:0] cand_valid;
    int unsigned           value;
    int unsigned           median;
    int unsigned           pixel;
    int                    b;
    int                    index;
    bit                    zero_vectors;
    bit                    band_lost;
    bit                    v1_lost;
    int unsigned           n_avail;
    int unsigned           n_excl;
    int unsigned           hist                                   [      64];
    int unsigned           excl_count                             [NUM_REFS];
    longint                mean_x_sum;
    longint                mean_y_sum;
    int unsigned           counted;
    int unsigned           bin;

    f.out_pix     = new[g.width * g.height];
    f.field_vx    = new[blocks];
    f.field_vy    = new[blocks];
    f.field_valid = new[blocks];
    f.keep        = new[blocks];
    f.block_sum   = new[blocks];
    f.block_dev   = new[blocks];
    f.sad_valid   = new[blocks];
    f.sad         = new[blocks];
    f.v1_x        = new[blocks];
    f.v1_y        = new[blocks];
    f.coarse_x    = new[blocks];
    f.coarse_y    = new[blocks];
    f.centre_x    = new[blocks];
    f.centre_y    = new[blocks];
    f.coarse_lost = new[blocks];
    f.v1_lost     = new[blocks];
    f.read_failed = '0;

    // failed tiles of every reference, and reads the block may add
    for (int k = 0; k < NUM_REFS; k++) begin
      ref_failed[k] = 1'b0;
      f.read_fail_block[k] = 0;
      if (k < int'(f.num_refs)) begin
        tile_failures(k, cur_refs[k], g);
        foreach (tile_fail[k][t])
        if (tile_fail[k][t] == FAIL_RANGE ||
              (tile_fail[k][t] == FAIL_SLOT && slot_poison_sets_read_err))
          f.events_optional[EV_READ_ERR] = 1'b1;
      end
    end
    if (estimators_present && f.num_refs > 0) begin
      band_poisoned = slot_failed[cur_refs[0].slot] && slot_poison_sets_read_err;
      if (band_failures(cur_refs[0], g) || band_poisoned) f.events_optional[EV_READ_ERR] = 1'b1;
    end

    n_avail    = 0;
    n_excl     = 0;
    counted    = 0;
    mean_x_sum = 0;
    mean_y_sum = 0;
    foreach (hist[i]) hist[i] = 0;
    foreach (excl_count[k]) excl_count[k] = 0;

    for (int by = 0; by < int'(g.blocks_y); by++) begin
      row_v1_valid = 1'b0;
      row_v1_x     = 0;
      row_v1_y     = 0;
      for (int bx = 0; bx < int'(g.blocks_x); bx++) begin
        b = by * int'(g.blocks_x) + bx;
        block_rect.x0 = bx * block;
        block_rect.y0 = by * block;
        block_rect.x1 = clamp(bx * block + block - 1, 0, width - 1);
        block_rect.y1 = clamp(by * block + block - 1, 0, height - 1);

        // block sums
        for (int j = 0; j < block; j++) begin
          row_at = clamp(by * block + j, 0, height - 1) * width;
          for (int i = 0; i < block; i++)
          block_pix[j*block+i] = f.stored_pix[row_at+clamp(bx*block+i, 0, width-1)];
        end
        sum = 0;
        for (int i = 0; i < block * block; i++) sum += block_pix[i];
        mean = int'((sum + longint'(block * block / 2)) >> (2 * g.block_log2));
        dev  = 0;
        for (int i = 0; i < block * block; i++)
        dev += block_pix[i] > mean ? block_pix[i] - mean : mean - block_pix[i];
        f.block_sum[b] = int'(sum);
        f.block_dev[b] = dev;

        // vectors, with the search windows charged on the way
        for (int k = 0; k < NUM_REFS; k++) begin
          vec_x[k] = 0;
          vec_y[k] = 0;
          sad[k]   = 0;
        end
        sad_ok = '0;
        if (estimators_present && f.num_refs > 0) begin
          estimate_block(f, g, bx, by, vec_x, vec_y, sad, coarse_x, coarse_y, band_lost, v1_lost);
          f.v1_x[b]        = vec_x[0];
          f.v1_y[b]        = vec_y[0];
          f.coarse_x[b]    = coarse_x;
          f.coarse_y[b]    = coarse_y;
          f.coarse_lost[b] = band_lost;
          f.v1_lost[b]     = v1_lost;
          for (int k = 0; k < NUM_REFS; k++) sad_ok[k] = k < int'(f.num_refs);
        end

        // warp sources, sticky from the first block in order
        for (int k = 0; k < int'(f.num_refs); k++)
        if (!ref_failed[k])
          charge(f, k, rect_failure(k, warp_source(block_rect, vec_x[k], vec_y[k]), g), b);

        // confidence
        for (int k = 0; k < NUM_REFS; k++) begin
          avail[k] = k < int'(f.num_refs) && !ref_failed[k];
          sad_excl[k] = avail[k] && sad_ok[k] &&
                        16 * longint'(sad[k]) > longint'(f.cfg.excl_mult) * dev;
          keep[k] = avail[k] && !sad_excl[k] && !(k >= 1 && cur_prev_cut);
          if (avail[k] && !keep[k]) excl_count[k]++;
        end
        if (avail[0]) begin
          n_avail++;
          if (sad_excl[0]) n_excl++;
        end
        if (avail[0] && sad_ok[0]) begin
          bin = (sad[0] >> (2 * g.block_log2)) >> (depth_bits(f.cfg.depth_code) - 8);
          hist[bin>63?63 : bin]++;
          counted++;
          mean_x_sum += vec_x[0];
          mean_y_sum += vec_y[0];
        end

        // A vector or SAD from a failed reference is undefined and reads as zero.
        f.keep[b]        = keep;
        f.field_valid[b] = avail;
        f.sad_valid[b]   = sad_ok & avail;
        for (int k = 0; k < NUM_REFS; k++) begin
          f.field_vx[b][k] = avail[k] ? 8'(vec_x[k]) : 8'h00;
          f.field_vy[b][k] = avail[k] ? 8'(vec_y[k]) : 8'h00;
          f.sad[b][k]      = avail[k] ? sad[k] : 0;
        end

        // median and blend of every block pixel inside the frame
        zero_vectors = 1'b1;
        for (int k = 0; k < NUM_REFS; k++)
        if (keep[k] && (vec_x[k] != 0 || vec_y[k] != 0)) zero_vectors = 1'b0;
        for (int y = block_rect.y0; y <= block_rect.y1; y++) begin
          for (int x = block_rect.x0; x <= block_rect.x1; x++) begin
            index = y * width + x;
            pixel = f.stored_pix[index];
            for (int k = 0; k < NUM_REFS; k++) begin
              cand[k]       = 0;
              cand_valid[k] = 1'b0;
              if (!keep[k]) continue;
              if (zero_vectors) begin
                cand[k]       = cur_refs[k].stored_pix[index];
                cand_valid[k] = 1'b1;
              end else begin
                cand_valid[k] = window_warp(k, x, y, vec_x[k], vec_y[k], width, height, value);
                cand[k]       = value;
              end
            end
            if (f.cfg.angles >= 2) begin
              median = mean_of(pixel, cand, cand_valid);
              f.mean_count[1+$countones(cand_valid)]++;
            end else begin
              median = median_of(pixel, cand, cand_valid);
            end
            f.out_pix[index] = shortint'(blend_of(median, pixel, f.cfg.weight));
          end
        end
      end
    end

    // scene cut and statistics
    f.scene_cut = estimators_present &&
                  256 * longint'(n_excl) > longint'(f.cfg.cut_fraction) * n_avail;
    if (f.scene_cut) f.events[EV_SCENE_CUT] = 1'b1;

    foreach (f.stats[i]) f.stats[i] = '0;
    if (stats_present) begin
      f.events[EV_STATS_READY] = 1'b1;
      for (int i = 0; i < 64; i++) f.stats[i] = hist[i];
      for (int k = 0; k < NUM_REFS; k++) f.stats[64+k] = excl_count[k];
      if (counted > 0) begin
        f.stats[68][15:0]  = 16'(mean_x_sum / longint'(counted));
        f.stats[68][31:16] = 16'(mean_y_sum / longint'(counted));
      end
      f.stats[69][0]     = f.scene_cut;
      f.stats[69][31:16] = 16'(f.frame_num);
      f.stats[70]        = counted;
      if (f.cfg.angles >= 2) begin
        f.stats[71][2:0] = 3'(f.steer);
        f.stats[71][6:4] = 3'(f.cfg.angles);
      end
    end
  endfunction

  // ===========================================================================
  // Motion estimation
  // ===========================================================================

  `include "vtnr_model_motion.svh"

endclass
