// =============================================================================
// vtnr_model_motion.svh : coarse, fine and composed motion search
// =============================================================================

// Included inside class vtnr_model.

  // ===========================================================================
  // Candidate order
  // ===========================================================================

  // lower cost, then smaller |vx| + |vy|, then first in raster order
  static function bit better(longint unsigned cost, int vx, int vy, longint unsigned best_cost,
                             int best_x, int best_y);
    int length = (vx < 0 ? -vx : vx) + (vy < 0 ? -vy : vy);
    int best_length = (best_x < 0 ? -best_x : best_x) + (best_y < 0 ? -best_y : best_y);

    if (cost != best_cost) return cost < best_cost;
    if (length != best_length) return length < best_length;
    if (vy != best_y) return vy < best_y;
    return vx < best_x;
  endfunction

  static function int abs_of(int value);
    return value < 0 ? -value : value;
  endfunction

  // ===========================================================================
  // Sub-sample offset
  // ===========================================================================

  // Offset in full pixels from the plain SADs of the winner and its two
  // neighbours on one axis, rounded to nearest with ties toward zero.
  static function int sub_offset(longint unsigned minus, longint unsigned winner,
                                 longint unsigned plus);
    longint den;
    longint n;
    int     sign;

    if (winner > minus || winner > plus) return 0;
    den = longint'(minus) + longint'(plus) - 2 * longint'(winner);
    if (den <= 0) return 0;
    n    = minus > plus ? longint'(minus - plus) : longint'(plus - minus);
    sign = minus > plus ? 1 : -1;
    if (4 * n <= den) return 0;
    if (4 * n <= 3 * den) return sign;
    return 2 * sign;
  endfunction

  // ===========================================================================
  // Block SAD against a clamped, interpolated reference
  // ===========================================================================

  // Block pixels outside the frame take the edge pixel's value, while the
  // reference position keeps the block coordinate and is clamped per sample.
  static function int unsigned block_sad(vtnr_model_frame f, vtnr_model_frame ref_frame, int x0,
                                         int y0, int block, int vx, int vy);
    int          ox = vx >>> 2;
    int          oy = vy >>> 2;
    int          fx = vx & 3;
    int          fy = vy & 3;
    int unsigned sum = 0;
    int unsigned p;
    int unsigned r;

    for (int j = 0; j < block; j++) begin
      for (int i = 0; i < block; i++) begin
        p = pix_clamped(f, x0 + i, y0 + j);
        r = interp_clamped(ref_frame, x0 + i + ox, y0 + j + oy, fx, fy);
        sum += p > r ? p - r : r - p;
      end
    end
    return sum;
  endfunction

  // Every vector lies within [-4R, 4R], so a window of B + 2R + 1 samples per
  // axis around the block holds every clamped sample that matching can read.
  protected function void load_windows(vtnr_model_frame f, geom_t g, int bx, int by);
    int block = int'(g.block);
    int range = int'(f.cfg.search_range);
    int column[];
    int line[];

    window_x0 = bx * block - range;
    window_y0 = by * block - range;
    window_side = block + 2 * range + 1;
    column = new[window_side];
    line = new[window_side];
    for (int i = 0; i < window_side; i++) begin
      column[i] = clamp(window_x0 + i, 0, int'(g.width) - 1);
      line[i]   = clamp(window_y0 + i, 0, int'(g.height) - 1) * int'(g.width);
    end
    for (int k = 0; k < int'(f.num_refs); k++) begin
      for (int j = 0; j < window_side; j++)
      for (int i = 0; i < window_side; i++)
      window[k][j*window_side+i] = cur_refs[k].stored_pix[line[j]+column[i]];
    end
  endfunction

  // warp of one pixel from the loaded window, as warp_of computes it
  protected function bit window_warp(int k, int x, int y, int vx, int vy, int width, int height,
                                     output int unsigned value);
    int ix = x + (vx >>> 2);
    int iy = y + (vy >>> 2);
    int fx = vx & 3;
    int fy = vy & 3;
    int at = (iy - window_y0) * window_side + ix - window_x0;

    value = 0;
    if (ix < 0 || iy < 0 || ix + (fx != 0 ? 1 : 0) >= width || iy + (fy != 0 ? 1 : 0) >= height)
      return 1'b0;
    if (fx == 0 && fy == 0) value = window[k][at];
    else
      value = ((4 - fx) * (4 - fy) * window[k][at] + fx * (4 - fy) * window[k][at+1] +
               (4 - fx) * fy * window[k][at+window_side] +
               fx * fy * window[k][at+window_side+1] + 8) >> 4;
    return 1'b1;
  endfunction

  // SAD of one vector, remembering the samples it read
  protected function int unsigned match(int k, vtnr_model_frame f, geom_t g, int bx, int by, int vx,
                                        int vy);
    int          block = int'(g.block);
    int          side = window_side;
    int          fx = vx & 3;
    int          fy = vy & 3;
    int          wa = (4 - fx) * (4 - fy);
    int          wb = fx * (4 - fy);
    int          wc = (4 - fx) * fy;
    int          wd = fx * fy;
    int          origin;
    int          at;
    int          r;
    int          p;
    int unsigned sum = 0;

    origin = (by * block + (vy >>> 2) - window_y0) * side + bx * block + (vx >>> 2) - window_x0;
    for (int j = 0; j < block; j++) begin
      for (int i = 0; i < block; i++) begin
        at = origin + j * side + i;
        if (fx == 0 && fy == 0) r = window[k][at];
        else
          r = (wa * window[k][at] + wb * window[k][at+1] + wc * window[k][at+side] +
               wd * window[k][at+side+1] + 8) >> 4;
        p = block_pix[j*block+i] + comp_off[k];
        sum += p > r ? p - r : r - p;
      end
    end
    return sum > SAD_LIMIT ? SAD_LIMIT : sum;
  endfunction

  // ===========================================================================
  // Decimated and field band reads
  // ===========================================================================

  // Band lines and field rows are read as bursts that exactly cover them, so
  // any failed byte or a failed slot row fails the whole line or row.
  protected function byte dec_line_failure(vtnr_model_frame ref_frame, geom_t g, int yd);
    longint unsigned addr = ref_frame.cfg.slot_base[ref_frame.slot] + g.frame_pages * PAGE_BYTES +
      longint'(yd) * g.dec_stride * BEAT_BYTES;

    if (range_hit(addr, addr + g.dec_stride * BEAT_BYTES)) return FAIL_RANGE;
    if (slot_failed[ref_frame.slot] && (4 * yd) / int'(g.block) >=
        int'(slot_fail_row[ref_frame.slot]))
      return FAIL_SLOT;
    return FAIL_NONE;
  endfunction

  protected function byte field_row_failure(vtnr_model_frame ref_frame, geom_t g, int ey);
    longint unsigned addr = ref_frame.cfg.slot_base[ref_frame.slot] +
      (g.frame_pages + g.dec_pages) * PAGE_BYTES + longint'(ey) * g.blocks_x * FIELD_BYTES;

    if (range_hit(addr, addr + g.blocks_x * FIELD_BYTES)) return FAIL_RANGE;
    if (slot_failed[ref_frame.slot] && ey >= int'(slot_fail_row[ref_frame.slot])) return FAIL_SLOT;
    return FAIL_NONE;
  endfunction

  // any failed byte in the decimated or field region of a reference
  protected function bit band_failures(vtnr_model_frame ref_frame, geom_t g);
    longint unsigned dec_base = ref_frame.cfg.slot_base[ref_frame.slot] +
      g.frame_pages * PAGE_BYTES;
    return range_hit(dec_base, dec_base + (g.dec_pages + g.field_pages) * PAGE_BYTES);
  endfunction

  // ===========================================================================
  // Coarse prediction
  // ===========================================================================

  // Columns of the decimated support at 8x8, 4 as in release 1.1 or 8
  int unsigned coarse_columns = 8;

  // coarse vectors of the block row above, then of the current row up to the
  // left neighbour, each (0, 0) where the coarse result was lost
  protected int coarse_row_x[];
  protected int coarse_row_y[];
  protected int coarse_left_x;
  protected int coarse_left_y;

  static function int median3(int a, int b, int c);
    int low = a < b ? a : b;
    int high = a < b ? b : a;
    return c < low ? low : (c > high ? high : c);
  endfunction

  // Left neighbour in the first row, else the median of left, above and
  // above-right, with the block above standing in beyond either edge.
  protected function void predict_coarse(int bx, int by, int blocks_x, output int pred_x,
                                         output int pred_y);
    int left_x;
    int left_y;
    int right_x;
    int right_y;

    if (by == 0) begin
      pred_x = bx == 0 ? 0 : coarse_left_x;
      pred_y = bx == 0 ? 0 : coarse_left_y;
      return;
    end
    left_x  = bx == 0 ? coarse_row_x[bx] : coarse_left_x;
    left_y  = bx == 0 ? coarse_row_y[bx] : coarse_left_y;
    right_x = bx == blocks_x - 1 ? coarse_row_x[bx] : coarse_row_x[bx+1];
    right_y = bx == blocks_x - 1 ? coarse_row_y[bx] : coarse_row_y[bx+1];
    pred_x  = median3(left_x, coarse_row_x[bx], right_x);
    pred_y  = median3(left_y, coarse_row_y[bx], right_y);
  endfunction

  // The entry of the block above is read before the winner replaces it.
  protected function void keep_coarse(int bx, int vx, int vy, bit lost);
    coarse_left_x    = lost ? 0 : vx;
    coarse_left_y    = lost ? 0 : vy;
    coarse_row_x[bx] = coarse_left_x;
    coarse_row_y[bx] = coarse_left_y;
  endfunction

  // Pen = PENALTY x 2^(D - 8) x N / 16
  static function longint unsigned coarse_penalty(vtnr_model_cfg cfg, int samples);
    return (longint'(cfg.penalty) << (depth_bits(cfg.depth_code) - 8)) * samples / 16;
  endfunction

  // ===========================================================================
  // Block estimate
  // ===========================================================================

  // corner cases of the search reached so far, for tests to judge their reach
  int unsigned coarse_at_edge = 0;
  int unsigned centre_clamped = 0;

  protected function void estimate_block(vtnr_model_frame f, geom_t g, int bx, int by,
                                         ref int vec_x[NUM_REFS],
                                         ref int vec_y[NUM_REFS], ref int unsigned sad[NUM_REFS],
                                         output int coarse_x, output int coarse_y,
                                         output bit coarse_lost, output bit v1_lost);
    vtnr_model_frame ref1 = cur_refs[0];
    int              block = int'(g.block);
    int              blocks_x = int'(g.blocks_x);
    int              block_index;
    int              range = int'(f.cfg.search_range);
    int              limit = 4 * range;
    int              span = (range + 3) / 4;
    int              dec_w = int'(g.dec_width);
    int              dec_h = int'(g.dec_height);
    int              columns = f.cfg.block16 ? 4 : int'(coarse_columns);
    int              sx                               [8];
    int              sy                               [4];
    int              pred_x;
    int              pred_y;
    longint unsigned pen;
    int              dc;
    int              dr;
    int              difference;
    int              level;
    longint unsigned cost;
    longint unsigned best_cost;
    longint unsigned plain                            [9][9];
    int              best_x;
    int              best_y;
    int              offset_x;
    int              offset_y;
    int              fine_x;
    int              fine_y;
    int              centre_x;
    int              centre_y;
    int              round_x;
    int              round_y;
    int              vx;
    int              vy;
    int              ex;
    int              ey;
    int              entry;
    int              b = by * int'(g.blocks_x) + bx;
    int              band_first;
    int              band_last;
    byte             cause;
    int              base_x;
    int              base_y;
    bit              row_failed;
    rect_t           area;

    load_windows(f, g, bx, by);
    foreach (comp_off[k]) comp_off[k] = 0;

    // coarse search on the decimated copies
    for (int i = 0; i < columns; i++)
    sx[i] = clamp(f.cfg.block16 ? 4 * bx + i : 2 * bx - (columns - 2) / 2 + i, 0, dec_w - 1);
    for (int j = 0; j < 4; j++)
    sy[j] = clamp(f.cfg.block16 ? 4 * by + j : 2 * by - 2 + j, 0, dec_h - 1);
    if (bx == 0 && by == 0) begin
      coarse_row_x = new[blocks_x];
      coarse_row_y = new[blocks_x];
    end
    predict_coarse(bx, by, blocks_x, pred_x, pred_y);
    pen = coarse_penalty(f.cfg, 4 * columns);

    best_cost = '1;
    best_x    = 0;
    best_y    = 0;
    for (int cy = -span; cy <= span; cy++) begin
      for (int cx = -span; cx <= span; cx++) begin
        cost = 0;
        level = coarse_level(f, ref1, g, sx, sy, columns, cx, cy);
        for (int j = 0; j < 4; j++) begin
          for (int i = 0; i < columns; i++) begin
            dc = int'(f.dec[sy[j]*dec_w+sx[i]]);
            dr = int'(ref1.dec[clamp(sy[j]+cy, 0, dec_h-1)*dec_w+clamp(sx[i]+cx, 0, dec_w-1)]) -
                 level;
            // The difference is taken as an int first. Added straight to the
            // unsigned cost it would be zero-extended, and a compensated
            // reference sample below zero would wrap the SAD.
            difference = dc > dr ? dc - dr : dr - dc;
            cost += longint'(difference);
          end
        end
        plain[cy+span][cx+span] = cost;
        cost += pen * (abs_of(cx - pred_x) + abs_of(cy - pred_y));
        if (better(cost, cx, cy, best_cost, best_x, best_y)) begin
          best_cost = cost;
          best_x    = cx;
          best_y    = cy;
        end
      end
    end
    coarse_x = best_x;
    coarse_y = best_y;

    // sub-sample offset per axis, both neighbours inside the search
    offset_x = 0;
    offset_y = 0;
    if (abs_of(best_x) < span)
      offset_x = sub_offset(plain[best_y+span][best_x+span-1], plain[best_y+span][best_x+span],
                            plain[best_y+span][best_x+span+1]);
    if (abs_of(best_y) < span)
      offset_y = sub_offset(plain[best_y+span-1][best_x+span], plain[best_y+span][best_x+span],
                            plain[best_y+span+1][best_x+span]);

    // decimated band, whole lines
    band_first = clamp(sy[0] - span, 0, dec_h - 1);
    band_last  = clamp(sy[3] + span, 0, dec_h - 1);
    coarse_lost = 1'b0;
    for (int yd = band_first; yd <= band_last; yd++) begin
      cause = dec_line_failure(ref1, g, yd);
      if (cause != FAIL_NONE) coarse_lost = 1'b1;
      charge(f, 0, cause, b);
    end
    keep_coarse(bx, coarse_x, coarse_y, coarse_lost);

    // fine round 1, full pixels around the clamped centre
    centre_x = clamp(4 * coarse_x + offset_x, -range, range);
    centre_y = clamp(4 * coarse_y + offset_y, -range, range);
    block_index = by * blocks_x + bx;
    f.centre_x[block_index] = centre_x;
    f.centre_y[block_index] = centre_y;
    if (abs_of(coarse_x) == span || abs_of(coarse_y) == span) coarse_at_edge++;
    if (centre_x != 4 * coarse_x + offset_x || centre_y != 4 * coarse_y + offset_y)
      centre_clamped++;
    fine_x   = centre_x;
    fine_y   = centre_y;
    area = clamped_rect(bx * block + centre_x - 3, bx * block + centre_x + block + 2,
                        by * block + centre_y - 3, by * block + centre_y + block + 2, g);
    cause = rect_failure(0, area, g);
    v1_lost = coarse_lost || cause != FAIL_NONE;
    charge(f, 0, cause, b);
    comp_off[0] = block_level(f, ref1, g, bx, by, centre_x, centre_y);
    best_cost = '1;
    best_x    = 0;
    best_y    = 0;
    for (int dy = -2; dy <= 2; dy++) begin
      for (int dx = -2; dx <= 2; dx++) begin
        if (abs_of(centre_x + dx) > range || abs_of(centre_y + dy) > range) continue;
        vx   = 4 * (centre_x + dx);
        vy   = 4 * (centre_y + dy);
        cost = match(0, f, g, bx, by, vx, vy);
        if (better(cost, vx, vy, best_cost, best_x, best_y)) begin
          best_cost = cost;
          best_x    = vx;
          best_y    = vy;
        end
      end
    end

    // fine rounds 2 and 3, half then quarter pixels
    for (int step = 2; step >= 1; step--) begin
      round_x = best_x;
      round_y = best_y;
      for (int j = -1; j <= 1; j++) begin
        for (int i = -1; i <= 1; i++) begin
          vx = round_x + step * i;
          vy = round_y + step * j;
          if (abs_of(vx) > limit || abs_of(vy) > limit) continue;
          cost = match(0, f, g, bx, by, vx, vy);
          if (better(cost, vx, vy, best_cost, best_x, best_y)) begin
            best_cost = cost;
            best_x    = vx;
            best_y    = vy;
          end
        end
      end
    end

    vec_x[0] = best_x;
    vec_y[0] = best_y;
    sad[0]   = int'(best_cost);

    // the warp source of reference 1, charged before the composer's windows
    area.x0 = bx * block;
    area.y0 = by * block;
    area.x1 = clamp(bx * block + block - 1, 0, int'(g.width) - 1);
    area.y1 = clamp(by * block + block - 1, 0, int'(g.height) - 1);
    if (!ref_failed[0]) charge(f, 0, rect_failure(0, warp_source(area, vec_x[0], vec_y[0]), g), b);
    if (!v1_lost) begin
      row_v1_valid = 1'b1;
      row_v1_x     = vec_x[0];
      row_v1_y     = vec_y[0];
    end
    if (f.num_refs < 2) return;

    // A lost v1 is replaced by the last good v1 of the row, else by the
    // fine-search centre when its band lines were good, else by zero.
    if (!v1_lost) begin
      base_x = vec_x[0];
      base_y = vec_y[0];
    end else if (row_v1_valid) begin
      base_x = row_v1_x;
      base_y = row_v1_y;
    end else if (!coarse_lost) begin
      base_x = 4 * fine_x;
      base_y = 4 * fine_y;
    end else begin
      base_x = 0;
      base_y = 0;
    end
    base_x = clamp(base_x, -limit, limit);
    base_y = clamp(base_y, -limit, limit);

    // field entry of frame t-1 under the displaced block centre, every flag
    // taken as clear when its row failed
    ex = clamp(bx * block + block / 2 + (base_x >>> 2), 0, int'(g.width) - 1) / block;
    ey = clamp(by * block + block / 2 + (base_y >>> 2), 0, int'(g.height) - 1) / block;
    entry = ey * int'(g.blocks_x) + ex;
    cause = field_row_failure(ref1, g, ey);
    row_failed = cause != FAIL_NONE;
    charge(f, 0, cause, b);

    // composed predictors for references 2 to 4, refined by one quarter pixel
    for (int k = 2; k <= int'(f.num_refs); k++) begin
      if (!row_failed && ref1.field_valid[entry][k-2]) begin
        centre_x = base_x + int'($signed(ref1.field_vx[entry][k-2]));
        centre_y = base_y + int'($signed(ref1.field_vy[entry][k-2]));
      end else begin
        centre_x = k * base_x;
        centre_y = k * base_y;
      end
      centre_x = clamp(centre_x, -limit, limit);
      centre_y = clamp(centre_y, -limit, limit);
      area = clamped_rect(bx * block + ((centre_x - 1) >>> 2),
                          bx * block + ((centre_x + 1) >>> 2) + block,
                          by * block + ((centre_y - 1) >>> 2),
                          by * block + ((centre_y + 1) >>> 2) + block, g);
      if (!ref_failed[k-1]) charge(f, k - 1, rect_failure(k - 1, area, g), b);
      comp_off[k-1] = block_level(f, cur_refs[k-1], g, bx, by, (centre_x + 1) >>> 2,
                                  (centre_y + 1) >>> 2);
      best_cost = '1;
      best_x    = 0;
      best_y    = 0;
      for (int j = -1; j <= 1; j++) begin
        for (int i = -1; i <= 1; i++) begin
          vx = centre_x + i;
          vy = centre_y + j;
          if (abs_of(vx) > limit || abs_of(vy) > limit) continue;
          cost = match(k - 1, f, g, bx, by, vx, vy);
          if (better(cost, vx, vy, best_cost, best_x, best_y)) begin
            best_cost = cost;
            best_x    = vx;
            best_y    = vy;
          end
        end
      end
      vec_x[k-1] = best_x;
      vec_y[k-1] = best_y;
      sad[k-1]   = int'(best_cost);
    end
  endfunction

  // ===========================================================================
  // Level compensation when compounding
  // ===========================================================================

  // Offset of one coarse candidate, floor((Sr - Sc + N/2) / N) over its support
  // of N decimated samples, edge-clamped like the differences. Zero at K = 1.
  protected function int coarse_level(vtnr_model_frame f, vtnr_model_frame ref_frame, geom_t g,
                                      const ref int sx[8], const ref int sy[4], input int columns,
                                      input int cx, input int cy);
    int     dec_w = int'(g.dec_width);
    int     dec_h = int'(g.dec_height);
    longint sum_cur = 0;
    longint sum_ref = 0;
    int     count = 0;

    if (f.cfg.angles < 2 || !coarse_level_present) return 0;
    foreach (sy[j]) begin
      for (int i = 0; i < columns; i++) begin
        sum_cur += f.dec[sy[j]*dec_w+sx[i]];
        sum_ref += ref_frame.dec[clamp(sy[j]+cy, 0, dec_h-1)*dec_w+clamp(sx[i]+cx, 0, dec_w-1)];
        count++;
      end
    end
    return level_shift(sum_ref - sum_cur, count);
  endfunction

  // Offset of one block and reference for the fine search and the composer's
  // refinement. The reference sum covers the B x B block at whole-pixel
  // position (hx, hy), edge-clamped as for matching.
  protected function int block_level(vtnr_model_frame f, vtnr_model_frame ref_frame, geom_t g,
                                     int bx, int by, int hx, int hy);
    int     block = int'(g.block);
    int     x0 = bx * block + hx;
    int     y0 = by * block + hy;
    int     index = by * int'(g.blocks_x) + bx;
    longint sum_cur = f.block_sum[index];
    longint sum_ref = 0;
    int     offset;

    if (f.cfg.angles < 2) return 0;
    for (int j = 0; j < block; j++)
    for (int i = 0; i < block; i++) sum_ref += pix_clamped(ref_frame, x0 + i, y0 + j);
    offset = level_shift(sum_ref - sum_cur, block * block);
    if (offset < 0) f.offsets_below++;
    if (offset > 0) f.offsets_above++;
    return offset;
  endfunction

  // floor((difference + count / 2) / count) for a power-of-two count
  static function int level_shift(longint difference, int count);
    int shift = $clog2(count);
    return int'((difference + count / 2) >>> shift);
  endfunction
