// =============================================================================
// tb_fine_pkg.sv : frames and reference search of the fine estimator
// =============================================================================

package tb_fine_pkg;
  import vtnr_pkg::*;

  // ===========================================================================
  // Content kinds
  // ===========================================================================

  localparam int CONTENT_MIXED = 0;  // shifted copy with noise and flat patches
  localparam int CONTENT_NOISE = 1;  // current and reference independent
  localparam int CONTENT_FLAT = 2;  // both images constant
  localparam int CONTENT_SMOOTH = 3;  // exact sub-pixel shift of a smooth texture
  localparam int CONTENT_DIAGONAL = 4;  // stripes along x + y, moved along x
  localparam int CONTENT_LEVEL = 5;  // shifted copy with a level step per band
  localparam int CONTENT_EXTREME = 6;  // samples at 0 or full scale only

  localparam int SAD_LIMIT = (1 << SAD_W) - 1;

  localparam int CENTRE_MIXED = 0;
  localparam int CENTRE_EXTREME = 1;  // -R, 0 or R per component
  localparam int CENTRE_OUTWARD = 2;  // off the nearest border
  localparam int CENTRE_SHIFT = 3;  // full pixel nearest to the frame's shift

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int magnitude(int value);
    return value < 0 ? -value : value;
  endfunction

  // floor(a / b) for b > 0
  function automatic int floor_div(int a, int b);
    return a >= 0 ? a / b : -((-a + b - 1) / b);
  endfunction

  // ===========================================================================
  // Image
  // ===========================================================================

  class fine_image;
    int          width;
    int          height;
    int unsigned pixel  [];

    function new(int width, int height);
      this.width  = width;
      this.height = height;
      pixel       = new[width * height];
    endfunction

    function int unsigned at(int x, int y);
      return pixel[clamp(y, 0, height-1)*width+clamp(x, 0, width-1)];
    endfunction

    function void put(int x, int y, int unsigned value);
      pixel[y*width+x] = value;
    endfunction

    // bilinear sample with every tap clamped into the image
    function int unsigned sample (int x, int y, int vx, int vy);
      int ix = x + (vx >>> 2);
      int iy = y + (vy >>> 2);
      int fx = vx & 3;
      int fy = vy & 3;
      int unsigned sum;

      sum = (4 - fx) * (4 - fy) * at(ix, iy) + fx * (4 - fy) * at(ix + 1, iy) +
          (4 - fx) * fy * at(ix, iy + 1) + fx * fy * at(ix + 1, iy + 1) + 8;
      return sum >> 4;
    endfunction
  endclass

  // ===========================================================================
  // Frame
  // ===========================================================================

  class fine_frame;
    int ctx_index;
    ctx_t ctx;
    int block;
    int range;
    int coarse_limit;  // C
    int width;
    int height;
    int blocks_x;
    int blocks_y;
    int unsigned mask;
    int shift_x;  // quarter pixels, current = reference moved by it
    int shift_y;
    int content;
    fine_image current;
    fine_image reference;
    int strips;
    int tile_rows;
    bit failed_tile[];  // tile_row x strips + strip
    vec_t centre_of[];  // full pixels per block, in block order
    bit sticky;
    int angles;  // K, level compensation from 2
    int level_of_band[];  // level added to the reference, per band of 8 lines
    int offset;  // level offset of the last block predicted
    int unsigned largest_sad;

    function new(int ctx_index, ctx_t ctx);
      this.ctx_index = ctx_index;
      this.ctx       = ctx;
      block          = ctx.cfg.block16 ? 16 : 8;
      range          = int'(ctx.cfg.search_range);
      coarse_limit   = (range + 3) / 4;
      width          = int'(ctx.cfg.width);
      height         = int'(ctx.cfg.height);
      blocks_x       = int'(ctx.geom.blocks_x);
      blocks_y       = int'(ctx.geom.blocks_y);
      mask           = int'(depth_mask(ctx.cfg.depth));
      current        = new(width, height);
      reference      = new(width, height);
      strips         = (width + STRIP_PIXELS - 1) / STRIP_PIXELS;
      tile_rows      = (height + TILE_LINES - 1) / TILE_LINES;
      failed_tile    = new[strips * tile_rows];
      sticky         = 1'b0;
      shift_x        = 0;
      shift_y        = 0;
      angles         = ctx.cfg.angles >= 2 ? int'(ctx.cfg.angles) : 1;
      offset         = 0;
      largest_sad    = 0;
    endfunction

    function string describe();
      return $sformatf("ctx %0d frame %0d %0dx%0d B=%0d R=%0d depth=%0d K=%0d ref_avail=%b",
                       ctx_index, ctx.frame, width, height, block, range, int'(ctx.cfg.depth),
                       angles, ctx.ref_avail);
    endfunction

    // =========================================================================
    // Content
    // =========================================================================

    function void fill(int content);
      this.content = content;
      case (content)
        CONTENT_FLAT: begin
          int unsigned level_cur = $urandom() & mask;
          int unsigned level_ref = ($urandom_range(0, 1) != 0) ? level_cur : ($urandom() & mask);
          foreach (current.pixel[i]) begin
            current.pixel[i]   = level_cur;
            reference.pixel[i] = level_ref;
          end
        end
        CONTENT_NOISE: begin
          foreach (current.pixel[i]) begin
            current.pixel[i]   = $urandom() & mask;
            reference.pixel[i] = $urandom() & mask;
          end
        end
        CONTENT_SMOOTH: begin
          fill_smooth(reference);
          pick_shift();
          shift_copy(0);
        end
        // Every whole-pixel vector with vx + vy equal to the shift costs
        // zero, so equal lengths leave the choice to the raster order.
        CONTENT_DIAGONAL: begin
          int unsigned stripe[] = new[width + height];
          foreach (stripe[i]) stripe[i] = $urandom() & mask;
          for (int y = 0; y < height; y++)
          for (int x = 0; x < width; x++) reference.put(x, y, stripe[x+y]);
          shift_x = 4 * ($urandom_range(0, 2 * range) - range);
          shift_y = 0;
          shift_copy(0);
        end
        CONTENT_LEVEL: begin
          if ($urandom_range(0, 1) != 0) fill_smooth(reference);
          else foreach (reference.pixel[i]) reference.pixel[i] = $urandom() & mask;
          pick_shift();
          shift_copy($urandom_range(0, 6));
          add_levels();
        end
        CONTENT_EXTREME: begin
          int pattern = $urandom_range(0, 2);
          for (int y = 0; y < height; y++) begin
            for (int x = 0; x < width; x++) begin
              bit high;
              case (pattern)
                0:       high = ((x + y) % 2) != 0;
                1:       high = ((x / 2 + y) % 2) != 0;
                default: high = $urandom_range(0, 1) != 0;
              endcase
              reference.put(x, y, high ? mask : 0);
              current.put(x, y, (high ^ ($urandom_range(0, 7) != 0)) ? mask : 0);
            end
          end
        end
        default: begin
          foreach (reference.pixel[i]) reference.pixel[i] = $urandom() & mask;
          pick_shift();
          shift_copy(12);
          add_flat_patches($urandom_range(0, 4));
        end
      endcase
    endfunction

    // A level step per band of 8 lines, of either sign and up to half of full
    // scale, added to the reference and clamped, as a shadow or an echo would.
    function void add_levels();
      level_of_band = new[(height + 7) / 8];
      foreach (level_of_band[b]) begin
        int spread = int'(mask) / 2;
        case ($urandom_range(0, 3))
          0:       level_of_band[b] = 0;
          1:       level_of_band[b] = $urandom_range(1, spread);
          2:       level_of_band[b] = -int'($urandom_range(1, spread));
          default: level_of_band[b] = int'($urandom_range(0, 2 * spread)) - spread;
        endcase
      end
      for (int y = 0; y < height; y++)
      for (int x = 0; x < width; x++)
      reference.put(x, y, clamp(int'(reference.at(x, y)) + level_of_band[y/8], 0, int'(mask)));
    endfunction

    function void pick_shift();
      shift_x = $urandom_range(0, 8 * range) - 4 * range;
      shift_y = $urandom_range(0, 8 * range) - 4 * range;
    endfunction

    // current(x, y) = reference at (x, y) + shift, with a share of pixels
    // disturbed by up to noise_percent of the depth
    function void shift_copy(int noise_percent);
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          int value = int'(reference.sample(x, y, shift_x, shift_y));
          if (noise_percent != 0 && $urandom_range(0, 99) < 30) begin
            int spread = int'(mask) * noise_percent / 100 + 1;
            value = clamp(value + $urandom_range(0, 2 * spread) - spread, 0, int'(mask));
          end
          current.put(x, y, value);
        end
      end
    endfunction

    // Values on a grid of 3 pixels, linearly interpolated, so that the cost
    // falls steadily towards the true shift. Coarser grids leave blocks with
    // one-dimensional texture, where round 1 settles along the wrong ridge.
    function void fill_smooth(fine_image image);
      localparam int GRID = 3;
      int grid_w = width / GRID + 2;
      int grid_h = height / GRID + 2;
      int unsigned knots[] = new[grid_w * grid_h];
      int unsigned top = mask < 4095 ? mask : 4095;

      foreach (knots[i]) knots[i] = $urandom_range(0, top);
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          int gx = x / GRID;
          int gy = y / GRID;
          int ax = x % GRID;
          int ay = y % GRID;
          int sum;
          sum = (GRID - ax) * (GRID - ay) * int'(knots[gy*grid_w+gx])
              + ax * (GRID - ay) * int'(knots[gy*grid_w+gx+1])
              + (GRID - ax) * ay * int'(knots[(gy+1)*grid_w+gx])
              + ax * ay * int'(knots[(gy+1)*grid_w+gx+1]);
          image.put(x, y, (sum + GRID * GRID / 2) / (GRID * GRID));
        end
      end
    endfunction

    // equal constant squares of 3B in both images, where candidates tie
    function void add_flat_patches(int count);
      for (int n = 0; n < count; n++) begin
        int          size = 3 * block;
        int          x0 = $urandom_range(0, width - 1) - block;
        int          y0 = $urandom_range(0, height - 1) - block;
        int unsigned level = $urandom() & mask;
        for (int y = y0; y < y0 + size; y++)
        for (int x = x0; x < x0 + size; x++)
        if (x >= 0 && x < width && y >= 0 && y < height) begin
          current.put(x, y, level);
          reference.put(x, y, level);
        end
      end
    endfunction

    function void fail_tiles(int count);
      for (int n = 0; n < count; n++) failed_tile[$urandom_range(0, strips*tile_rows-1)] = 1'b1;
    endfunction

    function bit tile_failed(int x, int y);
      return
          failed_tile[(clamp(y, 0, height-1)/TILE_LINES)*strips+clamp(x, 0, width-1)/STRIP_PIXELS];
    endfunction

    // =========================================================================
    // Block quantities
    // =========================================================================

    function int unsigned current_at(int bx, int by, int i, int j);
      return current.at(bx * block + i, by * block + j);
    endfunction

    function int unsigned block_sum(int bx, int by);
      int unsigned sum = 0;
      for (int j = 0; j < block; j++)
      for (int i = 0; i < block; i++) sum += current_at(bx, by, i, j);
      return sum;
    endfunction

    function int unsigned deviation(int bx, int by, int unsigned sum);
      int unsigned mean = (sum + block * block / 2) >> (block == 16 ? 8 : 6);
      int unsigned dev = 0;
      for (int j = 0; j < block; j++)
      for (int i = 0; i < block; i++)
      dev += int'(magnitude(int'(current_at(bx, by, i, j)) - int'(mean)));
      return dev;
    endfunction

    // Current pixels are edge-replicated, reference positions are not, so
    // a pixel past the frame compares its replica with its own position.
    // With K >= 2 each difference is reduced by the block's level offset and
    // the sum saturates.
    function int unsigned cost(int bx, int by, int vx, int vy, int off = 0);
      longint sad = 0;
      for (int j = 0; j < block; j++) begin
        for (int i = 0; i < block; i++) begin
          int x = bx * block + i;
          int y = by * block + j;
          sad += magnitude(int'(reference.sample(x, y, vx, vy)) - int'(current.at(x, y)) - off);
        end
      end
      return sad > SAD_LIMIT ? SAD_LIMIT : int'(sad);
    endfunction

    // (Sw - Sb + B^2/2) >>> log2(B^2), Sw over the B x B whole-pixel samples
    // at the search centre, clamped into the frame
    function int level_offset(int bx, int by, int hx, int hy, int unsigned block_sum);
      int sum_window = 0;
      if (angles < 2) return 0;
      for (int j = 0; j < block; j++)
      for (int i = 0; i < block; i++) sum_window += int'(reference.at(bx * block + hx + i,
                                                                      by * block + hy + j));
      return floor_div(sum_window - int'(block_sum) + block * block / 2, block * block);
    endfunction

    // the search centre is taken as given, in full pixels
    function int centre(logic signed [VEC_W-1:0] component);
      return int'(component);
    endfunction

    // =========================================================================
    // Search
    // =========================================================================

    static function bit better(int unsigned sad, int vx, int vy, int unsigned best_sad, int best_x,
                               int best_y);
      int length = magnitude(vx) + magnitude(vy);
      int best_length = magnitude(best_x) + magnitude(best_y);
      if (sad != best_sad) return sad < best_sad;
      if (length != best_length) return length < best_length;
      if (vy != best_y) return vy < best_y;
      return vx < best_x;
    endfunction

    function void search(int bx, int by, vec_t middle, output int vx, output int vy,
                         output int unsigned sad, input int off = 0);
      int          cx = centre(middle.x);
      int          cy = centre(middle.y);
      int          limit = 4 * range;
      int unsigned best_sad = '1;
      int          best_x = 0;
      int          best_y = 0;
      bit          found = 1'b0;

      // round 1, full pixels
      for (int dy = -2; dy <= 2; dy++) begin
        for (int dx = -2; dx <= 2; dx++) begin
          int px = cx + dx;
          int py = cy + dy;
          if (magnitude(px) <= range && magnitude(py) <= range) begin
            int unsigned sad_here = cost(bx, by, 4 * px, 4 * py, off);
            if (!found || better(sad_here, 4 * px, 4 * py, best_sad, best_x, best_y)) begin
              best_sad = sad_here;
              best_x   = 4 * px;
              best_y   = 4 * py;
              found    = 1'b1;
            end
          end
        end
      end

      // rounds 2 and 3, half then quarter pixels
      for (int step = 2; step >= 1; step--) begin
        int centre_x = best_x;
        int centre_y = best_y;
        for (int dy = -1; dy <= 1; dy++) begin
          for (int dx = -1; dx <= 1; dx++) begin
            int qx = centre_x + step * dx;
            int qy = centre_y + step * dy;
            if (magnitude(qx) <= limit && magnitude(qy) <= limit) begin
              int unsigned sad_here = cost(bx, by, qx, qy, off);
              if (better(sad_here, qx, qy, best_sad, best_x, best_y)) begin
                best_sad = sad_here;
                best_x   = qx;
                best_y   = qy;
              end
            end
          end
        end
      end

      vx  = best_x;
      vy  = best_y;
      sad = best_sad;
    endfunction

    // samples from c - 3 - grow to c + B + 2 + grow per axis, clamped into
    // the frame
    function void window(int bx, int by, vec_t middle, int grow, output int x0, output int x1,
                         output int y0, output int y1);
      int left = bx * block + centre(middle.x);
      int top = by * block + centre(middle.y);
      x0 = clamp(left - FINE_MARGIN_LO - grow, 0, width - 1);
      x1 = clamp(left + block + FINE_MARGIN_HI + grow, 0, width - 1);
      y0 = clamp(top - FINE_MARGIN_LO - grow, 0, height - 1);
      y1 = clamp(top + block + FINE_MARGIN_HI + grow, 0, height - 1);
    endfunction

    function bit window_failed(int bx, int by, vec_t middle);
      int x0;
      int x1;
      int y0;
      int y1;
      window(bx, by, middle, 0, x0, x1, y0, y1);
      for (int ty = y0 / TILE_LINES; ty <= y1 / TILE_LINES; ty++)
      for (int sx = x0 / STRIP_PIXELS; sx <= x1 / STRIP_PIXELS; sx++)
      if (failed_tile[ty*strips+sx]) return 1'b1;
      return 1'b0;
    endfunction

    // first block, in block order, whose window grown by grow covers the tile
    function int first_cover(int tile, int grow);
      int sx = tile % strips;
      int ty = tile / strips;
      for (int index = 0; index < blocks_x * blocks_y; index++) begin
        int x0;
        int x1;
        int y0;
        int y1;
        window(index % blocks_x, index / blocks_x, centre_of[index], grow, x0, x1, y0, y1);
        if (x0 / STRIP_PIXELS <= sx && sx <= x1 / STRIP_PIXELS && y0 / TILE_LINES <= ty
            && ty <= y1 / TILE_LINES)
          return index;
      end
      return -1;
    endfunction

    // Marks one tile that the first window to cover it reaches by its outer
    // column or line only, or that a window one pixel larger would reach
    // first, so that a window off by one pixel changes the outcome. Returns
    // 0 when no such tile is found.
    function bit fail_edge_tile(int attempts);
      for (int n = 0; n < attempts; n++) begin
        int tile = $urandom_range(0, strips * tile_rows - 1);
        int exact = first_cover(tile, 0);
        if (first_cover(tile, 1) != exact || first_cover(tile, -1) != exact) begin
          failed_tile[tile] = 1'b1;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // =========================================================================
    // Expected descriptor
    // =========================================================================

    // Returns the output descriptor and which of vec[0] and sad[0] are
    // defined. Blocks must be given in block order, for the sticky flag.
    function desc_t predict(desc_t in, output bit check_vec, output bit check_sad,
                            output bit window_hit);
      desc_t out = in;
      int    bx = int'(in.bx);
      int    by = int'(in.by);

      if (bx == 0 && by == 0) sticky = 1'b0;
      window_hit = 1'b0;

      out.dev_sum = SAD_W'(deviation(bx, by, int'(in.block_sum)));
      out.dev_valid = 1'b1;

      if (ctx.ref_avail[0]) begin
        int          vx;
        int          vy;
        int unsigned sad;
        window_hit = window_failed(bx, by, in.centre);
        sticky     = sticky | window_hit;
        offset     = level_offset(bx, by, centre(in.centre.x), centre(in.centre.y),
                                  int'(in.block_sum));
        search(bx, by, in.centre, vx, vy, sad, offset);
        if (sad > largest_sad) largest_sad = sad;
        out.vec[0].x     = vec_comp_t'(vx);
        out.vec[0].y     = vec_comp_t'(vy);
        out.sad[0]       = SAD_W'(sad);
        out.sad_valid[0] = 1'b1;
        out.failed[0]    = in.failed[0] | sticky;
        check_vec        = !out.failed[0];
        check_sad        = !out.failed[0];
      end else begin
        out.vec[0]       = '0;
        out.sad_valid[0] = 1'b0;
        check_vec        = 1'b1;
        check_sad        = 1'b0;
      end
      return out;
    endfunction

    // =========================================================================
    // Coarse vectors
    // =========================================================================

    function vec_t pick_centre(int bx, int by, int mode);
      vec_t middle;
      int   cx;
      int   cy;

      if (mode == CENTRE_MIXED) begin
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3, 4: mode = -1;
          5, 6: mode = CENTRE_SHIFT;
          7, 8: mode = CENTRE_EXTREME;
          default: mode = CENTRE_OUTWARD;
        endcase
      end

      case (mode)
        CENTRE_EXTREME: begin
          cx = range * (int'($urandom_range(0, 2)) - 1);
          cy = range * (int'($urandom_range(0, 2)) - 1);
        end
        CENTRE_OUTWARD: begin
          cx = int'($urandom_range(0, 2 * range)) - range;
          cy = int'($urandom_range(0, 2 * range)) - range;
          if (bx == 0) cx = -range;
          if (bx == blocks_x - 1) cx = range;
          if (by == 0) cy = -range;
          if (by == blocks_y - 1) cy = range;
        end
        CENTRE_SHIFT: begin
          cx = clamp(floor_div(shift_x + 2, 4), -range, range);
          cy = clamp(floor_div(shift_y + 2, 4), -range, range);
        end
        default: begin
          cx = int'($urandom_range(0, 2 * range)) - range;
          cy = int'($urandom_range(0, 2 * range)) - range;
        end
      endcase
      middle.x = vec_comp_t'(cx);
      middle.y = vec_comp_t'(cy);
      return middle;
    endfunction

    // Moves one pixel of a share of the blocks so that Sw - Sb + B^2/2 is a
    // multiple of B^2, where the rounding of the offset is decided.
    function int force_ties(int percent);
      int n = block * block;
      int count = 0;
      if (angles < 2) return 0;
      foreach (centre_of[index]) begin
        int bx = index % blocks_x;
        int by = index / blocks_x;
        int x = bx * block;
        int y = by * block;
        int delta;
        int value;
        if ($urandom_range(0, 99) >= percent) continue;
        // a pixel on the last column or line is replicated into the block
        if (x >= width - 1 || y >= height - 1) continue;
        delta = 0;
        for (int j = 0; j < block; j++)
        for (int i = 0; i < block; i++) delta += int'(reference.at(x + centre(centre_of[index].x) + i,
                                                                    y + centre(centre_of[index].y) + j));
        delta = delta - int'(block_sum(bx, by)) - n / 2;
        delta = ((delta % n) + n) % n;
        value = int'(current.at(x, y));
        if (value + delta > int'(mask)) delta -= n;
        if (value + delta < 0) continue;
        current.put(x, y, value + delta);
        count++;
      end
      return count;
    endfunction

    function void pick_all_centres(int mode);
      centre_of = new[blocks_x * blocks_y];
      foreach (centre_of[i]) centre_of[i] = pick_centre(i % blocks_x, i / blocks_x, mode);
    endfunction

    // block and its whole search reach lie inside the frame
    function bit interior(int bx, int by, vec_t middle);
      int x0 = bx * block + centre(middle.x) - FINE_MARGIN_LO;
      int x1 = bx * block + centre(middle.x) + block + FINE_MARGIN_HI;
      int y0 = by * block + centre(middle.y) - FINE_MARGIN_LO;
      int y1 = by * block + centre(middle.y) + block + FINE_MARGIN_HI;
      return x0 >= 0 && y0 >= 0 && x1 < width && y1 < height
          && (bx + 1) * block <= width && (by + 1) * block <= height;
    endfunction
  endclass

  // ===========================================================================
  // Block in flight
  // ===========================================================================

  class fine_expect;
    desc_t     want;
    bit        check_vec;
    bit        check_sad;
    int        row;  // bench row number, for line-buffer reuse
    fine_frame frame;
  endclass

endpackage
