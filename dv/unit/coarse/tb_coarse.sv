// =============================================================================
// tb_coarse.sv : unit testbench of vtnr_coarse against a direct search
// =============================================================================

module tb_coarse;
  import vtnr_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned MAX_FRAMES = 12;
  localparam int unsigned MAX_DEC_H = MAX_HEIGHT / DEC_FACTOR;
  localparam int unsigned MAX_BLOCKS_X = MAX_WIDTH / 8;
  localparam int unsigned LB_ROOM = LB_LINES;
  localparam int unsigned MAX_ERRORS = 1000;
  localparam int unsigned STALL_CYCLES = 200_000;

  // ===========================================================================
  // Clock, reset and unit
  // ===========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  ctx_t         [  NUM_CTX-1:0] ctx_table;
  slot_commit_t [NUM_SLOTS-1:0] slot_commit;
  logic                         dec_valid = 1'b0;
  dec_beat_t                    dec_beat;
  logic                         in_valid = 1'b0;
  logic                         in_ready;
  desc_t                        in_desc;
  logic                         out_valid;
  logic                         out_ready = 1'b0;
  desc_t                        out_desc;
  logic                         post_valid;
  logic                         post_ready = 1'b0;
  cache_post_t                  post;
  handle_t                      post_handle = '0;
  logic                         req_valid;
  logic                         req_ready = 1'b0;
  dma_rd_req_t                  req;
  logic                         rd_valid = 1'b0;
  logic         [   WORD_W-1:0] rd_data;
  logic                         rd_last = 1'b0;
  logic                         rd_err = 1'b0;

  always #5 clk = !clk;

  vtnr_coarse u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ctx_table   (ctx_table),
      .i_slot_commit (slot_commit),
      .i_dec_valid   (dec_valid),
      .i_dec         (dec_beat),
      .i_desc_valid  (in_valid),
      .o_desc_ready  (in_ready),
      .i_desc        (in_desc),
      .o_desc_valid  (out_valid),
      .i_desc_ready  (out_ready),
      .o_desc        (out_desc),
      .o_post_valid  (post_valid),
      .i_post_ready  (post_ready),
      .o_post        (post),
      .i_post_handle (post_handle),
      .o_rd_req_valid(req_valid),
      .i_rd_req_ready(req_ready),
      .o_rd_req      (req),
      .i_rd_valid    (rd_valid),
      .i_rd_data     (rd_data),
      .i_rd_last     (rd_last),
      .i_rd_err      (rd_err)
  );

  // ===========================================================================
  // Scenario
  // ===========================================================================

  string mode;
  int unsigned seed;
  int unsigned errors = 0;
  int unsigned total_blocks = 0;
  int unsigned frames;
  int unsigned watchdog_cycles;
  int unsigned cycle = 0;

  // memory and flow knobs
  int unsigned read_latency = 40;
  int unsigned req_ready_pct = 100;
  int unsigned out_ready_pct = 100;
  int unsigned out_gap_max = 120;  // idle cycles of the sink after each descriptor
  int unsigned out_wait = 0;
  int unsigned post_ready_pct = 100;
  int unsigned commit_period = 0;  // cycles per committed row, 0 for all at once
  bit beat_errors = 1'b0;  // errors only on the beats of bad lines
  int unsigned bad_line_pct = 0;
  bit slot_fail = 1'b0;
  bit frame_gap = 1'b0;  // the source pauses between frames
  bit perf = 1'b0;
  bit debug = 1'b0;
  int fixed_range = 0;
  int fixed_penalty = -1;
  int fixed_block16 = -1;
  int fixed_depth = 0;  // bits, 0 to draw
  int fixed_angles = 0;  // K, 0 to draw
  int fixed_width = 0;
  int fixed_height = 0;
  // Decimated columns of the 8x8 support. 4 selects release 1.1's 4x4
  // support, so the bench runs against a design without the 8x4 support.
  int support_columns = 8;
  int level_step = 0;  // reference level shift of the level mode

  // one frame
  int unsigned f_width[MAX_FRAMES];
  int unsigned f_height[MAX_FRAMES];
  bit f_block16[MAX_FRAMES];
  int unsigned f_range[MAX_FRAMES];
  int unsigned f_penalty[MAX_FRAMES];
  int unsigned f_depth[MAX_FRAMES];  // bits
  int unsigned f_angles[MAX_FRAMES];
  int f_shift_x[MAX_FRAMES];  // true motion to the reference, decimated pixels
  int f_shift_y[MAX_FRAMES];
  int f_level[MAX_FRAMES];  // reference level less the current level
  bit f_ref[MAX_FRAMES];
  int unsigned f_fail_row[MAX_FRAMES];  // of the frame's own slot, when slot_fail
  int unsigned f_first_line[MAX_FRAMES];  // ring line sequence of its first line
  int unsigned f_first_row[MAX_FRAMES];  // global block row of its first row
  geom_t f_geom[MAX_FRAMES];
  cfg_t f_cfg[MAX_FRAMES];
  bit f_bad_line[MAX_FRAMES][MAX_DEC_H];

  // decimated frames, [frame][line][sample]
  logic [PIXEL_W-1:0] dec_image[MAX_FRAMES][][];

  int unsigned next_handle = 0;  // of the stand-in cache's ring

  // slot bases, in pages
  logic [PAGE_W-1:0] slot_base[NUM_SLOTS];

  function automatic int clampi(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic int absi(int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic int blocks_of(int size, bit block16);
    return block16 ? (size + 15) / 16 : (size + 7) / 8;
  endfunction

  // ===========================================================================
  // Scenario set-up
  // ===========================================================================

  // sample of the 8-bit texture scale at depth d, with random low bits
  function automatic logic [PIXEL_W-1:0] scaled(int value, int unsigned depth);
    int top = (1 << depth) - 1;
    int low = (depth > 8) ? $urandom_range(0, (1 << (depth - 8)) - 1) : 0;
    return PIXEL_W'(clampi((value << (depth - 8)) + low, 0, top));
  endfunction

  function automatic int unsigned draw_depth();
    case ($urandom_range(0, 3))
      0:       return 8;
      1:       return 10;
      2:       return 12;
      default: return 16;
    endcase
  endfunction

  function automatic depth_e depth_code(int unsigned depth);
    case (depth)
      8:       return DEPTH_8;
      10:      return DEPTH_10;
      12:      return DEPTH_12;
      default: return DEPTH_16;
    endcase
  endfunction

  function automatic int signed_draw(int low, int high);
    int magnitude = $urandom_range(low, high);
    return $urandom_range(0, 1) ? magnitude : -magnitude;
  endfunction

  // Every block or area of blocks moves on its own, and about half of the
  // blocks of the first and last columns sit in flat holes of both frames,
  // where every candidate has the same SAD and the winner is the
  // prediction. Neighbouring vectors differ, so the edge rules of the
  // prediction decide the winners of the holes.
  task automatic carve_mosaic(int f, int dw, int dh);
    int                 c = (int'(f_range[f]) + 3) / 4;
    int                 bxs = blocks_of(f_width[f], f_block16[f]);
    int                 bys = blocks_of(f_height[f], f_block16[f]);
    // At 8x8 the motion takes areas of 4 x 2 blocks, so most 8x4 supports
    // lie in one area.
    int                 area_x = f_block16[f] ? 4 : 8;
    int                 area_y = 4;
    int                 columns = f_block16[f] ? 4 : support_columns;
    int                 top = (1 << f_depth[f]) - 1;
    logic [PIXEL_W-1:0] level = PIXEL_W'(128 << (f_depth[f] - 8));
    bit                 hole[][];

    hole = new[bys];
    foreach (hole[by]) begin
      hole[by] = new[bxs];
      foreach (hole[by][bx]) hole[by][bx] = (bx == 0 || bx == bxs - 1) && ($urandom_range(0, 1) == 0);
    end

    // holes of the reference, wide enough for every candidate
    for (int by = 0; by < bys; by++) begin
      for (int bx = 0; bx < bxs; bx++) begin
        int x0 = f_block16[f] ? 4 * bx : 2 * bx - (columns / 2 - 1);
        int y0 = f_block16[f] ? 4 * by : 2 * by - 2;
        if (!hole[by][bx]) continue;
        for (int y = clampi(y0 - c, 0, dh - 1); y <= clampi(y0 + 3 + c, 0, dh - 1); y++) begin
          for (int x = clampi(x0 - c, 0, dw - 1); x <= clampi(x0 + columns - 1 + c, 0, dw - 1); x++) begin
            dec_image[f-1][y][x] = level;
          end
        end
      end
    end

    // motion by areas
    for (int ay = 0; ay * area_y < dh; ay++) begin
      for (int ax = 0; ax * area_x < dw; ax++) begin
        int shift_x = $urandom_range(0, 2 * c) - c;
        int shift_y = $urandom_range(0, 2 * c) - c;
        for (int y = ay * area_y; y < (ay + 1) * area_y && y < dh; y++) begin
          for (int x = ax * area_x; x < (ax + 1) * area_x && x < dw; x++) begin
            dec_image[f][y][x] = PIXEL_W'(clampi(
                int'(dec_image[f-1][clampi(y+shift_y, 0, dh-1)][clampi(x+shift_x, 0, dw-1)]) +
                ($urandom_range(0, 3) << (f_depth[f] - 8)), 0, top));
          end
        end
      end
    end

    // supports of the holes in the current frame
    for (int by = 0; by < bys; by++) begin
      for (int bx = 0; bx < bxs; bx++) begin
        int x0 = f_block16[f] ? 4 * bx : 2 * bx - (columns / 2 - 1);
        int y0 = f_block16[f] ? 4 * by : 2 * by - 2;
        if (!hole[by][bx]) continue;
        for (int y = clampi(y0, 0, dh - 1); y <= clampi(y0 + 3, 0, dh - 1); y++) begin
          for (int x = clampi(x0, 0, dw - 1); x <= clampi(x0 + columns - 1, 0, dw - 1); x++) begin
            dec_image[f][y][x] = level;
          end
        end
      end
    end
  endtask

  task automatic plan_frames();
    int unsigned line = 0;
    int unsigned row = 0;
    int          dw;
    int          dh;
    int          top;
    int unsigned page = 16;

    // every slot gets room for the largest frame of the test
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_base[s] = PAGE_W'(page + s * 4096);
    end

    for (int f = 0; f < frames; f++) begin
      case (mode)
        "wide": begin
          f_width[f]  = $urandom_range(1000, 1400);
          f_height[f] = $urandom_range(64, 80);
        end
        "sparse": begin
          f_width[f]  = 1024;
          f_height[f] = $urandom_range(64, 100);
        end
        "full": begin
          f_width[f]  = MAX_WIDTH;
          f_height[f] = 64;
        end
        "perf8", "perf16": begin
          f_width[f]  = 512;
          f_height[f] = 256;
        end
        "perf8_wide", "perf16_wide": begin
          f_width[f]  = 2048;
          f_height[f] = 128;
        end
        "surface": begin
          f_width[f]  = 192;
          f_height[f] = 320;
        end
        "narrow": begin
          f_width[f]  = $urandom_range(0, 1) ? 64 : $urandom_range(65, 80);
          f_height[f] = $urandom_range(64, 160);
        end
        default: begin
          f_width[f]  = $urandom_range(64, 300);
          f_height[f] = $urandom_range(64, 160);
        end
      endcase
      if (fixed_width > 0) f_width[f] = fixed_width;
      if (fixed_height > 0) f_height[f] = fixed_height;
      if (mode == "perf8" || mode == "perf8_wide") f_block16[f] = 1'b0;
      else if (mode == "perf16" || mode == "perf16_wide") f_block16[f] = 1'b1;
      else if (fixed_block16 >= 0) f_block16[f] = fixed_block16[0];
      else if (f > 0 && $urandom_range(0, 3) != 0) f_block16[f] = f_block16[f-1];
      else f_block16[f] = 1'($urandom_range(0, 1));

      // Designed frames keep the penalty at the scale they were made for.
      if (mode == "surface") f_depth[f] = 8;
      else if (mode == "full") f_depth[f] = 16;
      else if (fixed_depth > 0) f_depth[f] = fixed_depth;
      else f_depth[f] = draw_depth();
      if (fixed_angles > 0) f_angles[f] = fixed_angles;
      else if (mode == "surface") f_angles[f] = 1;
      else f_angles[f] = $urandom_range(0, 1) ? 1 : $urandom_range(2, MAX_ANGLES);

      // a reference needs the size, block, depth and K of the frame before
      f_ref[f] = (f > 0) && (mode != "noref" || $urandom_range(0, 1) == 1);
      if (f_ref[f]) begin
        f_width[f]   = f_width[f-1];
        f_height[f]  = f_height[f-1];
        f_block16[f] = f_block16[f-1];
        f_depth[f]   = f_depth[f-1];
        f_angles[f]  = f_angles[f-1];
      end
      f_range[f] = perf ? 16 : $urandom_range(4, 16);
      if (mode == "newframe" || mode == "level") f_range[f] = $urandom_range(8, 16);
      f_penalty[f] = (mode == "penalty" || mode == "lost") ?
          $urandom_range(0, 255) : ($urandom_range(0, 2) == 0) ? $urandom_range(0, 40) : 0;
      if (mode == "newframe" || mode == "lost") f_penalty[f] = $urandom_range(20, 255);
      if (mode == "narrow" || mode == "mosaic") f_penalty[f] = $urandom_range(5, 60);
      if (fixed_range > 0) f_range[f] = fixed_range;
      if (fixed_penalty >= 0) f_penalty[f] = fixed_penalty;
      f_fail_row[f] = $urandom_range(0, blocks_of(f_height[f], f_block16[f]) - 1);

      f_cfg[f] = '0;
      f_cfg[f].width = DIM_W'(f_width[f]);
      f_cfg[f].height = DIM_W'(f_height[f]);
      f_cfg[f].block16 = f_block16[f];
      f_cfg[f].search_range = RANGE_W'(f_range[f]);
      f_cfg[f].penalty = 8'(f_penalty[f]);
      f_cfg[f].depth = depth_code(f_depth[f]);
      f_cfg[f].angles = ANGLES_W'(f_angles[f]);
      f_cfg[f].hist_depth = 3'd2;
      for (int s = 0; s < NUM_SLOTS; s++) f_cfg[f].slot_base[s] = slot_base[s];
      f_geom[f] = geom_of(f_cfg[f]);

      f_first_line[f] = line;
      f_first_row[f] = row;
      line += blocks_of(f_height[f], f_block16[f]) * (f_block16[f] ? 16 : 8);
      row += blocks_of(f_height[f], f_block16[f]);

      // motion and level change to the reference
      dw = int'(f_geom[f].dec_width);
      dh = int'(f_geom[f].dec_height);
      top = (1 << f_depth[f]) - 1;
      dec_image[f] = new[dh];
      f_shift_x[f] = $urandom_range(0, 6) - 3;
      f_shift_y[f] = $urandom_range(0, 6) - 3;
      f_level[f] = 0;
      if (mode == "newframe") begin
        f_shift_x[f] = signed_draw(1, (f_range[f] + 3) / 4);
        f_shift_y[f] = signed_draw(1, (f_range[f] + 3) / 4);
      end
      if (mode == "level") begin
        f_shift_x[f] = $urandom_range(0, 4) - 2;
        f_shift_y[f] = $urandom_range(0, 4) - 2;
        f_level[f] = ((f % 2) ? level_step : -level_step) << (f_depth[f] - 8);
      end
      if (mode == "surface") begin
        design_frame(f, dw, dh);
        continue;
      end

      // images: a shifted copy of the previous one with noise, or fresh texture
      for (int y = 0; y < dh; y++) begin
        dec_image[f][y] = new[dw];
        for (int x = 0; x < dw; x++) begin
          int texture = (x * 37 + y * 91) % 256;
          if (f_ref[f] && (mode == "level" || $urandom_range(0, 7) != 0)) begin
            dec_image[f][y][x] = PIXEL_W'(clampi(
                int'(dec_image[f-1][clampi(y+f_shift_y[f], 0, dh-1)][
                    clampi(x+f_shift_x[f], 0, dw-1)]) - f_level[f] +
                ($urandom_range(0, 3) << (f_depth[f] - 8)), 0, top));
          end else if (mode == "flat") begin
            dec_image[f][y][x] = scaled(125 + $urandom_range(0, 1), f_depth[f]);
          end else if (mode == "full") begin
            dec_image[f][y][x] = 16'($urandom_range(0, 65535));
          end else if (mode == "level") begin
            dec_image[f][y][x] = scaled(64 + texture / 4 + $urandom_range(0, 63), f_depth[f]);
          end else begin
            dec_image[f][y][x] = scaled(texture / 2 + $urandom_range(0, 127), f_depth[f]);
          end
        end
        f_bad_line[f][y] = ($urandom_range(0, 99) < bad_line_pct);
      end

      if ((mode == "narrow" || mode == "mosaic") && f_ref[f]) carve_mosaic(f, dw, dh);

      // Near-black last rows and columns, so that a compensated reference
      // sample of an edge block can fall below zero.
      if (mode == "edge") begin
        for (int y = 0; y < dh; y++) begin
          for (int x = 0; x < dw; x++) begin
            if (y >= dh - 3 || x >= dw - 3) begin
              dec_image[f][y][x] = scaled($urandom_range(0, 3), f_depth[f]);
            end
          end
        end
      end

      // The first block row of every frame is flat, so its vectors follow
      // the prediction alone.
      if (mode == "newframe") begin
        for (int y = 0; y < (f_block16[f] ? 4 : 2) && y < dh; y++) begin
          for (int x = 0; x < dw; x++) dec_image[f][y][x] = scaled(128, f_depth[f]);
        end
      end

      // one bad line a frame, often the first, where each burst is one line
      if (mode == "sparse") begin
        f_bad_line[f][($urandom_range(0, 1)==0)?0 : $urandom_range(1, dh-1)] = 1'b1;
      end
      // one bad line below the first rows, so later rows see lost blocks above
      if (mode == "lost") f_bad_line[f][$urandom_range(4, dh-9)] = 1'b1;
      for (int y = dh; y < MAX_DEC_H; y++) f_bad_line[f][y] = 1'b0;
    end
  endtask

  // ===========================================================================
  // Constructed cost surfaces
  // ===========================================================================

  // Against a current frame of constant level, a reference of that level
  // plus g(x) + h(y) gives the plain SAD 4 x G(cx) + columns x H(cy), where
  // G and H are sums of g and h over the support's columns and its four
  // rows. Designs on G are scaled by columns / 4, so the margins of every
  // design against the penalty stay those of the 4x4 support. Designs are
  // placed far enough apart that none shares a sample with another.
  // Designed frames run at depth 8 with samples above 8 bits, which the
  // coarse unit takes as they come.
  localparam int unsigned LEVEL = 1000;
  localparam int unsigned DESIGN_KINDS = 16;

  int unsigned design_count = 0;
  // each axis takes the kinds in turn
  int unsigned axis_designs[2] = '{0, 0};

  // Profile of the sums over the candidates -C to C, with the winner
  // intended at w and its neighbours a and b above it.
  function automatic void design_profile(int kind, int c, int penalty, ref longint profile[]);
    int     w = (c > 1) ? int'($urandom_range(0, 2 * c - 2)) - (c - 1) : 0;
    longint a;
    longint b;
    longint slope;
    design_count++;
    a = 0;
    b = 0;
    case (kind)
      0: begin  // 4n = den
        a = 500;
        b = 300;
      end
      1: begin
        a = 300;
        b = 500;
      end
      2: begin  // just past 0.5
        a = 510;
        b = 300;
      end
      3: begin  // 4n = 3 den
        a = 700;
        b = 100;
      end
      4: begin
        a = 100;
        b = 700;
      end
      5: begin  // just past 1.5
        a = 710;
        b = 100;
      end
      6: begin
        a = 100;
        b = 710;
      end
      7: w = 0;  // flat around the origin
      8: begin
        // With a penalty, the winner sits above its outer neighbour by less
        // than the penalty. Without one, the outer neighbour equals it.
        w = (c > 1) ? $urandom_range(0, c - 1) : 0;
        a = 900;
        b = (penalty >= 8) ? -longint'(penalty / 8) : 0;
      end
      9: begin  // winner at +C
        w = c;
        a = 400;
      end
      10: begin  // winner at -C
        w = -c;
        b = 400;
      end
      11: begin  // offset 2 toward the nearer end of the range
        w = (c > 1) ? (c - 1) * ($urandom_range(0, 1) ? 1 : -1) : 0;
        a = (w >= 0) ? 710 : 100;
        b = (w >= 0) ? 100 : 710;
      end
      12: begin
        // Kind 8 mirrored. A winner above one neighbour holds only where the
        // prediction lies on the side away from that neighbour, so the two
        // kinds together reach the case whatever the prediction.
        w = (c > 1) ? -int'($urandom_range(0, c - 1)) : 0;
        a = (penalty >= 8) ? -longint'(penalty / 8) : 0;
        b = 900;
      end
      default: ;
    endcase
    slope = 1000;
    for (int t = -c; t <= c; t++) begin
      if (kind >= 13) profile[t+c] = 60 * $urandom_range(0, 7);
      else if (t == w) profile[t+c] = 0;
      else if (t == w - 1) profile[t+c] = a;
      else if (t == w + 1) profile[t+c] = b;
      else profile[t+c] = (a > b ? a : b) + slope * ((t > w) ? t - w : w - t);
    end
  endfunction

  // Samples s0 - C to s0 + span - 1 + C whose sliding sums of span give the
  // profile times scale
  function automatic void design_line(int kind, int c, int penalty, int span, int scale,
                                      ref int line[]);
    longint profile[];
    longint value  [];
    longint lowest = 0;
    profile = new[2 * c + 1];
    value   = new[2 * c + span];
    design_profile(kind, c, penalty, profile);
    foreach (profile[t]) profile[t] *= scale;
    for (int t = 0; t < span; t++) value[t] = 0;
    for (int t = 0; t < 2 * c; t++) value[t+span] = value[t] + profile[t+1] - profile[t];
    foreach (value[t]) if (value[t] < lowest) lowest = value[t];
    line = new[2 * c + span];
    foreach (value[t]) line[t] = int'(value[t] - lowest);
  endfunction

  // Even frames carry designs on H, or on G in alternate designed frames.
  // Odd frames are flat current frames.
  task automatic design_frame(int f, int dw, int dh);
    int c = (int'(f_range[f]) + 3) / 4;
    int columns = f_block16[f] ? 4 : support_columns;
    // first support column of a whole block, and a pitch of whole blocks
    int first = f_block16[f] ? 4 : 5;
    int pitch = (columns == 4) ? 12 : 16;
    int g[];
    int h[];
    int line[];
    bit on_x = (f % 4) == 2;

    g = new[dw];
    h = new[dh];
    foreach (g[x]) g[x] = 0;
    foreach (h[y]) h[y] = 0;
    if (f % 2 == 0) begin
      // rows 4 + 12m start a support at both block sizes (by = 1 + 3m or 3 + 6m)
      for (int s0 = on_x ? first : 4; s0 + (on_x ? columns : 4) - 1 + c < (on_x ? dw : dh);
           s0 += (on_x ? pitch : 12)) begin
        design_line(axis_designs[on_x] % DESIGN_KINDS, c, int'(f_penalty[f]),
                    on_x ? columns : 4, on_x ? columns / 4 : 1, line);
        axis_designs[on_x]++;
        foreach (line[t]) begin
          if (on_x) g[s0-c+t] = line[t];
          else h[s0-c+t] = line[t];
        end
      end
    end
    for (int y = 0; y < dh; y++) begin
      dec_image[f][y] = new[dw];
      for (int x = 0; x < dw; x++) dec_image[f][y][x] = PIXEL_W'(LEVEL + g[x] + h[y]);
      f_bad_line[f][y] = 1'b0;
    end
  endtask

  // ===========================================================================
  // Frame t-1 in memory
  // ===========================================================================

  function automatic logic [ADDR_W-1:0] dec_base(int f);
    return {f_cfg[f].slot_base[f % NUM_SLOTS], PAGE_BITS'(0)} +
           {(ADDR_W - PAGE_BITS)'(f_geom[f].dec_offset), PAGE_BITS'(0)};
  endfunction

  // beat at an address of the decimated region of frame f, or a bad flag
  function automatic logic [WORD_W-1:0] memory_beat(int f, logic [ADDR_W-1:0] addr, output bit bad,
                                                    output bit in_frame);
    logic   [WORD_W-1:0] data;
    longint              offset;
    int                  stride;
    int                  y;
    int                  beat;
    data     = '0;
    offset   = (longint'(addr) - longint'(dec_base(f))) / BEAT_BYTES;
    stride   = int'(f_geom[f].dec_stride);
    y        = 0;
    beat     = 0;
    bad      = 1'b0;
    in_frame = (offset >= 0) && (offset < longint'(f_geom[f].dec_height) * stride);
    if (in_frame) begin
      y    = int'(offset / stride);
      beat = int'(offset % stride);
      bad = f_bad_line[f][y];
      for (int i = 0; i < STRIP_PIXELS; i++) begin
        if (beat * 16 + i < int'(f_geom[f].dec_width)) begin
          data[16*i+:16] = dec_image[f][y][beat*16+i];
        end
      end
    end
    return data;
  endfunction

  // ===========================================================================
  // Context table and commit counters
  // ===========================================================================

  int          open_frame_count = 0;  // frames whose context has been written

  // The context is written at the frame's start, before its first line, and
  // the counters of its slot restart at zero.
  task automatic open_frame(int f);
    ctx_t entry;
    entry                = '0;
    entry.valid          = 1'b1;
    entry.frame          = FRAME_W'(f + 100);
    entry.cfg            = f_cfg[f];
    entry.geom           = f_geom[f];
    entry.slot           = SLOT_W'(f % NUM_SLOTS);
    entry.num_refs       = f_ref[f] ? 3'd1 : 3'd0;
    entry.ref_avail      = {3'b000, f_ref[f]};
    entry.ref_slot[0]    = SLOT_W'((f + NUM_SLOTS - 1) % NUM_SLOTS);
    entry.ref_slot[1]    = SLOT_W'((f + NUM_SLOTS - 2) % NUM_SLOTS);
    ctx_table[f%NUM_CTX] = entry;
    slot_commit[f%NUM_SLOTS] = '0;
    slot_commit[f%NUM_SLOTS].dec_rows = (commit_period == 0) ? f_geom[f].blocks_y : '0;
    slot_commit[f%NUM_SLOTS].failed = slot_fail;
    slot_commit[f%NUM_SLOTS].fail_row = BY_W'(f_fail_row[f]);
    open_frame_count = f + 1;
  endtask

  // The slot of frame f counts its rows as they would be written, one every
  // commit_period cycles from the frame's start.
  always @(posedge clk) begin
    if (rst_n && commit_period != 0 && (cycle % commit_period) == 0) begin
      for (int f = 0; f < open_frame_count; f++) begin
        int s;
        s = f % NUM_SLOTS;
        if (f + NUM_SLOTS >= open_frame_count && slot_commit[s].dec_rows < f_geom[f].blocks_y) begin
          slot_commit[s].dec_rows <= slot_commit[s].dec_rows + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Current decimated lines
  // ===========================================================================

  int unsigned rows_out = 0;  // global block rows whose last block left the unit
  int unsigned rows_tapped = 0;  // global block rows whose lines were all sent
  int unsigned row_first_line[int unsigned];

  task automatic tap_frames();
    for (int f = 0; f < frames; f++) begin
      int b;
      int rows;
      b = f_block16[f] ? 16 : 8;
      rows = blocks_of(f_height[f], f_block16[f]);
      for (int r = 0; r < rows; r++) begin
        int unsigned g;
        int unsigned line;
        g = f_first_row[f] + r;
        line = f_first_line[f] + r * b;
        row_first_line[g] = line;
        // The context is written at the start of frame, before any line. A
        // source that pauses between frames starts the next one only after
        // every earlier block has left.
        if (r == 0 && frame_gap) begin
          while (rows_out < g) @(posedge clk);
          repeat ($urandom_range(1, 200)) @(posedge clk);
        end
        if (r == 0) open_frame(f);
        for (int j = 0; j < b / 4; j++) begin
          int yd;
          int stride;
          int unsigned last_line;
          yd = r * b / 4 + j;
          stride = int'(f_geom[f].dec_stride);
          if (yd >= int'(f_geom[f].dec_height)) break;
          // Ring line n is written only while n - released < 48. The lines
          // of a row are taken as released once its last block has left
          // this unit, the earliest the emitter and the write-out could.
          last_line = f_first_line[f] + ((4 * yd + 3 < f_height[f]) ? 4 * yd + 3 : f_height[f] - 1);
          while (rows_out < g && last_line - row_first_line[rows_out] >= LB_ROOM) @(posedge clk);
          for (int beat = 0; beat < stride; beat++) begin
            @(negedge clk);
            dec_valid      = 1'b1;
            dec_beat.ctx   = CTX_W'(f % NUM_CTX);
            dec_beat.group = DEC_GROUP_W'((line + 4 * j) >> 2);
            dec_beat.beat  = DEC_BEAT_W'(beat);
            dec_beat.last  = (beat == stride - 1);
            dec_beat.data  = '0;
            for (int i = 0; i < STRIP_PIXELS; i++) begin
              if (beat * 16 + i < int'(f_geom[f].dec_width)) begin
                dec_beat.data[16*i+:16] = dec_image[f][yd][beat*16+i];
              end
            end
            if (!perf && $urandom_range(0, 3) == 0) begin
              @(negedge clk);
              dec_valid = 1'b0;
            end
          end
          @(negedge clk);
          dec_valid = 1'b0;
        end
        rows_tapped = g + 1;
      end
    end
  endtask

  // ===========================================================================
  // Descriptors in
  // ===========================================================================

  desc_t       sent_q        [         $];
  int unsigned frame_first_in[MAX_FRAMES];
  int          sent_frame_q  [         $];

  task automatic drive_frames();
    for (int f = 0; f < frames; f++) begin
      int b;
      int bxs;
      int bys;
      b = f_block16[f] ? 16 : 8;
      bxs = blocks_of(f_width[f], f_block16[f]);
      bys = blocks_of(f_height[f], f_block16[f]);
      for (int by = 0; by < bys; by++) begin
        int unsigned g;
        g = f_first_row[f] + by;
        // The row is in the line buffer once its first lines have been
        // tapped, and its descriptors never come before the frame's context.
        while (rows_tapped + 1 < g + 1 || open_frame_count <= f) @(posedge clk);
        for (int bx = 0; bx < bxs; bx++) begin
          desc_t d;
          d            = '0;
          d.ctx        = CTX_W'(f % NUM_CTX);
          d.rowseq     = ROWSEQ_W'(g);
          d.lb_line    = LB_LINE_W'($urandom_range(0, 47));
          d.dec_group  = DEC_GROUP_W'((f_first_line[f] + by * b) >> 2);
          d.bx         = BX_W'(bx);
          d.by         = BY_W'(by);
          d.row_last   = (bx == bxs - 1);
          d.frame_last = (bx == bxs - 1) && (by == bys - 1);
          d.block_sum  = SUM_W'($urandom);
          d.dev_sum    = SAD_W'($urandom);
          d.dev_valid  = 1'($urandom);
          d.vec_valid  = NUM_REFS'($urandom);
          d.sad_valid  = NUM_REFS'($urandom);
          d.vec        = {$urandom, $urandom};
          d.sad        = {$urandom, $urandom, $urandom};
          d.failed     = NUM_REFS'($urandom_range(0, 15) == 0 ? $urandom : 0);
          d.keep       = NUM_REFS'($urandom);
          // written by the unit, so they arrive with random values
          d.coarse_lost = 1'($urandom);
          d.v1_lost     = 1'($urandom);
          d.posted      = NUM_REFS'($urandom);
          d.handle      = {$urandom, $urandom};
          @(negedge clk);
          in_valid = 1'b1;
          in_desc  = d;
          @(posedge clk);
          while (!in_ready) @(posedge clk);
          sent_q.push_back(d);
          if (bx == 0 && by == 0) frame_first_in[f] = cycle;
          sent_frame_q.push_back(f);
          @(negedge clk);
          in_valid = 1'b0;
          if (!perf && $urandom_range(0, 7) == 0) repeat ($urandom_range(1, 30)) @(negedge clk);
        end
      end
    end
  endtask

  // ===========================================================================
  // Memory reads
  // ===========================================================================

  typedef struct {
    int unsigned       due;
    logic [ADDR_W-1:0] addr;
    bit                last;
    bit                err;
    int                frame;
  } beat_t;

  beat_t       beat_q            [         $];
  int unsigned read_requests = 0;
  int unsigned read_beats = 0;
  int unsigned failed_bursts = 0;
  bit          failed_line       [MAX_FRAMES] [MAX_DEC_H];

  // frame whose reference a request reads, from its context tag
  function automatic int frame_of_ctx(logic [CTX_W-1:0] ctx);
    for (int f = frames - 1; f >= 0; f--) begin
      if ((f % NUM_CTX) == ctx && f < open_frame_count) return f;
    end
    return -1;
  endfunction

  // A request is split as the DMA does: bursts of up to 16 beats that stop
  // at every 4 KB boundary. A burst with a bad beat fails every line it
  // touches.
  task automatic accept_request(dma_rd_req_t r);
    int                       f;
    int                       ref_frame;
    int unsigned              start;
    int                       left;
    logic        [ADDR_W-1:0] addr;
    longint                   first_offset;
    int                       stride;
    int                       line_first;
    int                       line_last;
    bit                       bad;
    bit                       in_frame;
    bit                       burst_bad;
    beat_t                    b;
    f         = frame_of_ctx(r.ctx);
    ref_frame = f - 1;
    start     = cycle + read_latency;
    left      = int'(r.beats);
    addr      = r.addr;
    read_requests++;
    if (debug) $display("%0d request addr 0x%0h beats %0d ctx %0d", cycle, r.addr, r.beats, r.ctx);
    if (f < 1 || !f_ref[f]) begin
      $display("ERROR request for ctx %0d with no reference frame", r.ctx);
      errors++;
      return;
    end
    stride = int'(f_geom[ref_frame].dec_stride);
    first_offset = longint'(r.addr - dec_base(ref_frame)) / BEAT_BYTES;
    if (r.addr[4:0] != 0 || first_offset < 0 || (first_offset % stride) != 0 ||
        (int'(r.beats) % stride) != 0 || r.beats == 0 || r.beats > 256) begin
      $display("ERROR request addr 0x%0h beats %0d not whole lines of frame %0d", r.addr, r.beats,
               ref_frame);
      errors++;
    end
    if (r.slot != SLOT_W'(ref_frame % NUM_SLOTS) || r.frame != FRAME_W'(f + 100)) begin
      $display("ERROR request slot %0d frame %0d", r.slot, r.frame);
      errors++;
    end
    line_last = int'((first_offset + longint'(r.beats) - 1) / stride);
    if (((4 * line_last) / (f_block16[f] ? 16 : 8)) >= int'(slot_commit[ref_frame % NUM_SLOTS].dec_rows)) begin
      $display("ERROR request reads line %0d before its row is committed (%0d rows)", line_last,
               slot_commit[ref_frame%NUM_SLOTS].dec_rows);
      errors++;
    end
    while (left > 0) begin
      int burst;
      int page_left;
      burst = 16;
      page_left = 128 - int'(addr[11:5]);
      if (page_left < burst) burst = page_left;
      if (left < burst) burst = left;
      burst_bad = 1'b0;
      for (int k = 0; k < burst; k++) begin
        void'(memory_beat(ref_frame, addr + ADDR_W'(k * 32), bad, in_frame));
        burst_bad |= bad;
      end
      if (burst_bad) begin
        failed_bursts++;
        line_first = int'((longint'(addr - dec_base(ref_frame)) / BEAT_BYTES) / stride);
        line_last  = int'((longint'(addr - dec_base(ref_frame)) / BEAT_BYTES + burst - 1) / stride);
        for (int y = line_first; y <= line_last; y++) failed_line[ref_frame][y] = 1'b1;
      end
      for (int k = 0; k < burst; k++) begin
        void'(memory_beat(ref_frame, addr, bad, in_frame));
        b.due   = start;
        b.addr  = addr;
        b.last  = (left == 1);
        b.err   = beat_errors ? bad : burst_bad;
        b.frame = ref_frame;
        beat_q.push_back(b);
        addr += ADDR_W'(32);
        left--;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && req_valid && req_ready) begin
      accept_request(req);
    end
  end

  always @(negedge clk) begin
    bit bad;
    bit in_frame;
    req_ready = rst_n && ($urandom_range(0, 99) < req_ready_pct);
    rd_valid  = 1'b0;
    rd_last   = 1'b0;
    rd_err    = 1'b0;
    if (rst_n && beat_q.size() != 0 && beat_q[0].due <= cycle && (perf || $urandom_range(
            0, 9
        ) != 0)) begin
      beat_t b;
      b = beat_q.pop_front();
      rd_valid = 1'b1;
      rd_last = b.last;
      rd_err = b.err;
      rd_data = memory_beat(b.frame, b.addr, bad, in_frame);
      // data of a failed beat is undefined
      if (b.err) rd_data = {8{$urandom}};
      read_beats++;
      if (debug) $display("%0d beat addr 0x%0h last %0d", cycle, b.addr, b.last);
    end
    if (out_valid && out_ready) out_wait = $urandom_range(0, out_gap_max);
    else if (out_wait != 0) out_wait--;
    out_ready  = (out_wait == 0) && ($urandom_range(0, 99) < out_ready_pct);
    post_ready  = ($urandom_range(0, 99) < post_ready_pct);
    post_handle = handle_t'(next_handle);
  end

  // ===========================================================================
  // Reference search
  // ===========================================================================

  function automatic logic [PIXEL_W-1:0] sample (int f, int x, int y);
    return dec_image[f][clampi(y, 0, int'(f_geom[f].dec_height)-1)][
        clampi(x, 0, int'(f_geom[f].dec_width)-1)];
  endfunction

  // Offset in full pixels on one axis from the winner's plain SAD and its two
  // neighbours', rounded to nearest with ties toward zero.
  function automatic int sub_offset(longint minus, longint winner, longint plus);
    longint den;
    longint n;
    den = minus + plus - 2 * winner;
    n   = (minus > plus) ? minus - plus : plus - minus;
    if (winner > minus || winner > plus || den <= 0 || 4 * n <= den) return 0;
    return ((minus > plus) ? 1 : -1) * ((4 * n > 3 * den) ? 2 : 1);
  endfunction

  // offset cases seen on the blocks checked
  typedef enum int {
    CASE_OFFSET_ZERO,
    CASE_OFFSET_ONE,
    CASE_OFFSET_TWO,
    CASE_TIE_HALF,
    CASE_TIE_ONE_HALF,
    CASE_FLAT,
    CASE_CONCAVE,
    CASE_EDGE,
    CASE_CLAMPED,
    CASES
  } offset_case_e;

  int unsigned case_count[CASES];
  int unsigned below_zero = 0;  // compensated reference samples below zero
  string case_name[CASES] = '{
      "offset 0",
      "offset 1",
      "offset 2",
      "tie 4n = den",
      "tie 4n = 3 den",
      "flat, den 0",
      "winner above a neighbour",
      "neighbour outside the search",
      "centre clamped to the range"
  };

  function automatic void count_axis(longint minus, longint winner, longint plus, bit both_in,
                                     int offset);
    longint den;
    longint n;
    den = minus + plus - 2 * winner;
    n   = (minus > plus) ? minus - plus : plus - minus;
    case_count[CASE_OFFSET_ZERO + absi(offset)]++;
    if (!both_in) begin
      case_count[CASE_EDGE]++;
      return;
    end
    if (winner > minus || winner > plus) case_count[CASE_CONCAVE]++;
    else if (den == 0) case_count[CASE_FLAT]++;
    else if (4 * n == den) case_count[CASE_TIE_HALF]++;
    else if (4 * n == 3 * den) case_count[CASE_TIE_ONE_HALF]++;
  endfunction

  // best (cx, cy) of one block, its fine-search centre, and whether its
  // window holds a failed line
  task automatic search_block(int f, int bx, int by, int px, int py, output int best_x,
                              output int best_y, output int centre_x, output int centre_y,
                              output bit window_bad, output longint win_offset);
    int     c;
    int     dw;
    int     dh;
    int     columns;
    int     count;
    int     xs        [8];
    int     ys        [4];
    longint pen;
    longint best_cost;
    int     best_size;
    int     b;
    int     offset_x;
    int     offset_y;
    longint current_sum;
    longint plain     [-int'(MAX_COARSE):int'(MAX_COARSE)][-int'(MAX_COARSE):int'(MAX_COARSE)];
    c = (f_range[f] + 3) / 4;
    dw = int'(f_geom[f].dec_width);
    dh = int'(f_geom[f].dec_height);
    best_cost = -1;
    best_size = 0;
    b = f_block16[f] ? 16 : 8;

    // support, and the penalty per unit of distance from the prediction
    columns = f_block16[f] ? 4 : support_columns;
    count = 4 * columns;
    for (int k = 0; k < columns; k++) begin
      xs[k] = clampi(f_block16[f] ? 4 * bx + k : 2 * bx - (columns / 2 - 1) + k, 0, dw - 1);
    end
    for (int k = 0; k < 4; k++) begin
      ys[k] = clampi(f_block16[f] ? 4 * by + k : 2 * by - 2 + k, 0, dh - 1);
    end
    pen = (longint'(f_penalty[f]) << (f_depth[f] - 8)) * count / 16;
    current_sum = 0;
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < columns; i++) current_sum += sample(f, xs[i], ys[j]);
    end

    for (int cy = -c; cy <= c; cy++) begin
      for (int cx = -c; cx <= c; cx++) begin
        longint sad;
        longint cost;
        longint reference_sum;
        longint offset;
        int     size;
        sad  = 0;
        size = absi(cx) + absi(cy);

        // level offset of the two supports, zero without compounding
        reference_sum = 0;
        for (int j = 0; j < 4; j++) begin
          for (int i = 0; i < columns; i++) reference_sum += sample(f - 1, xs[i] + cx, ys[j] + cy);
        end
        offset = 0;
        if (f_angles[f] >= 2) offset = (reference_sum - current_sum + count / 2) >>> $clog2(count);

        for (int j = 0; j < 4; j++) begin
          for (int i = 0; i < columns; i++) begin
            if (int'(sample(f - 1, xs[i] + cx, ys[j] + cy)) - int'(offset) < 0) below_zero++;
            sad += absi(int'(sample(f - 1, xs[i] + cx, ys[j] + cy)) -
                        int'(sample(f, xs[i], ys[j])) - int'(offset));
          end
        end
        plain[cy][cx] = sad;
        cost = sad + pen * (absi(cx - px) + absi(cy - py));
        if (best_cost < 0 || cost < best_cost || (cost == best_cost && size < best_size)) begin
          best_cost = cost;
          best_size = size;
          best_x    = cx;
          best_y    = cy;
          win_offset = offset;
        end
      end
    end

    // sub-sample offset and the clamped centre
    offset_x = (absi(best_x) < c) ? sub_offset(
        plain[best_y][best_x-1], plain[best_y][best_x], plain[best_y][best_x+1]
    ) : 0;
    offset_y = (absi(best_y) < c) ? sub_offset(
        plain[best_y-1][best_x], plain[best_y][best_x], plain[best_y+1][best_x]
    ) : 0;
    centre_x = clampi(4 * best_x + offset_x, -int'(f_range[f]), int'(f_range[f]));
    centre_y = clampi(4 * best_y + offset_y, -int'(f_range[f]), int'(f_range[f]));
    count_axis(absi(best_x) < c ? plain[best_y][best_x-1] : 0, plain[best_y][best_x],
               absi(best_x) < c ? plain[best_y][best_x+1] : 0, absi(best_x) < c, offset_x);
    count_axis(absi(best_y) < c ? plain[best_y-1][best_x] : 0, plain[best_y][best_x],
               absi(best_y) < c ? plain[best_y+1][best_x] : 0, absi(best_y) < c, offset_y);
    if (centre_x != 4 * best_x + offset_x) case_count[CASE_CLAMPED]++;
    if (centre_y != 4 * best_y + offset_y) case_count[CASE_CLAMPED]++;

    window_bad = 1'b0;
    for (int y = clampi(ys[0] - c, 0, dh - 1); y <= clampi(ys[3] + c, 0, dh - 1); y++) begin
      if (failed_line[f-1][y]) window_bad = 1'b1;
      if (slot_fail && (4 * y) / b >= int'(f_fail_row[f-1])) window_bad = 1'b1;
    end
  endtask

  // ===========================================================================
  // Descriptors out
  // ===========================================================================

  // The stand-in cache takes posts with random ready and answers each with
  // the next handle of its ring, as the tile cache does.
  typedef struct {
    cache_post_t post;
    handle_t     handle;
  } taken_post_t;

  taken_post_t taken_q[$];
  int unsigned posts_taken = 0;
  bit          post_waiting = 1'b0;
  cache_post_t post_held;

  always @(posedge clk) begin
    if (rst_n) begin
      if (post_waiting && (!post_valid || post !== post_held)) begin
        $display("ERROR post withdrawn or changed while waiting");
        errors++;
      end
      if (post_valid && post_ready) begin
        taken_post_t taken;
        taken.post   = post;
        taken.handle = post_handle;
        taken_q.push_back(taken);
        posts_taken++;
        next_handle = (next_handle + 1) % NUM_HANDLES;
      end
      post_waiting <= post_valid && !post_ready;
      post_held    <= post;
    end
  end

  int unsigned out_count = 0;
  int unsigned ref_blocks = 0;
  int unsigned failed_blocks = 0;
  int unsigned lost_blocks = 0;
  int unsigned nonzero_vectors = 0;
  int unsigned moved_centres = 0;
  int unsigned true_vectors = 0;
  bit          sticky = 1'b0;
  int unsigned frame_first_out     [MAX_FRAMES];
  int unsigned frame_last_out      [MAX_FRAMES];
  int unsigned frame_blocks        [MAX_FRAMES];

  // ===========================================================================
  // Coarse prediction
  // ===========================================================================

  // Coarse vectors of the row above and of the current row, as the model
  // decided them. A lost block is held as (0, 0).
  int above_x[MAX_BLOCKS_X];
  int above_y[MAX_BLOCKS_X];
  bit above_lost[MAX_BLOCKS_X];
  int row_x[MAX_BLOCKS_X];
  int row_y[MAX_BLOCKS_X];
  bit row_lost[MAX_BLOCKS_X];
  bit last_row_moved[MAX_FRAMES];  // some block of the frame's last row moved

  function automatic int median3(int a, int b, int c);
    if (a > b) return (b > c) ? b : (a > c) ? c : a;
    return (a > c) ? a : (b > c) ? c : b;
  endfunction

  // Left, above and above-right in later rows, the left neighbour alone in
  // the first row. Neighbours past the left or right edge are the block above.
  task automatic predict(int bx, int by, int bxs, output int px, output int py,
                         output bit lost_neighbour);
    int left_x;
    int left_y;
    int right_x;
    int right_y;
    bit left_lost;
    bit right_lost;
    lost_neighbour = 1'b0;
    if (by == 0) begin
      px = (bx == 0) ? 0 : row_x[bx-1];
      py = (bx == 0) ? 0 : row_y[bx-1];
      lost_neighbour = (bx != 0) && row_lost[bx-1];
      return;
    end
    left_x     = (bx == 0) ? above_x[0] : row_x[bx-1];
    left_y     = (bx == 0) ? above_y[0] : row_y[bx-1];
    left_lost  = (bx == 0) ? above_lost[0] : row_lost[bx-1];
    right_x    = (bx == bxs - 1) ? above_x[bx] : above_x[bx+1];
    right_y    = (bx == bxs - 1) ? above_y[bx] : above_y[bx+1];
    right_lost = (bx == bxs - 1) ? above_lost[bx] : above_lost[bx+1];
    px = median3(left_x, above_x[bx], right_x);
    py = median3(left_y, above_y[bx], right_y);
    lost_neighbour = left_lost || above_lost[bx] || right_lost;
  endtask

  // ===========================================================================
  // Coverage
  // ===========================================================================

  // place: 0 first row and column, 1 first row, 2 first column, 3 last
  // column, 4 interior; offset: sign of the winner's level offset at K >= 2
  class Coverage;
    int place;
    bit block16;
    bit lost_neighbour;
    bit own_lost;
    bit previous_moved;
    int penalty;
    int depth;
    int angles;
    int offset;

    covergroup cg_prediction;
      cp_place: coverpoint place {
        bins first_row_first_column = {0}; bins first_row = {1}; bins first_column = {2};
        bins last_column = {3}; bins interior = {4};
      }
      cp_block16: coverpoint block16 {bins b8 = {0}; bins b16 = {1};}
      cp_lost_neighbour: coverpoint lost_neighbour {bins none = {0}; bins lost = {1};}
      cp_own_lost: coverpoint own_lost {bins kept = {0}; bins lost = {1};}
      x_place_block: cross cp_place, cp_block16;
    endgroup

    // first row of a frame behind a frame whose last row moved
    covergroup cg_new_frame;
      cp_previous_moved: coverpoint previous_moved {bins still = {0}; bins moved = {1};}
      cp_block16: coverpoint block16 {bins b8 = {0}; bins b16 = {1};}
      x_moved_block: cross cp_previous_moved, cp_block16;
    endgroup

    covergroup cg_cost;
      cp_penalty: coverpoint penalty {bins zero = {0}; bins between = {[1 : 254]}; bins full = {255};}
      cp_depth: coverpoint depth {bins d8 = {8}; bins d10 = {10}; bins d12 = {12}; bins d16 = {16};}
      cp_angles: coverpoint angles {
        bins k1 = {1}; bins k2 = {2}; bins k3 = {3}; bins k4 = {4}; bins k5 = {5};
      }
      cp_block16: coverpoint block16 {bins b8 = {0}; bins b16 = {1};}
      x_angles_block: cross cp_angles, cp_block16;
    endgroup

    covergroup cg_level;
      cp_offset: coverpoint offset {bins negative = {-1}; bins zero = {0}; bins positive = {1};}
      cp_block16: coverpoint block16 {bins b8 = {0}; bins b16 = {1};}
      x_offset_block: cross cp_offset, cp_block16;
    endgroup

    function new();
      cg_prediction = new();
      cg_new_frame  = new();
      cg_cost       = new();
      cg_level      = new();
    endfunction
  endclass

  Coverage cov = new();

  task automatic sample_block(int f, int bx, int by, int bxs, bit lost_neighbour, bit own_lost,
                              longint offset);
    cov.place = (by == 0) ? ((bx == 0) ? 0 : 1) : (bx == 0) ? 2 : (bx == bxs - 1) ? 3 : 4;
    cov.block16 = f_block16[f];
    cov.lost_neighbour = lost_neighbour;
    cov.own_lost = own_lost;
    cov.penalty = int'(f_penalty[f]);
    cov.depth = int'(f_depth[f]);
    cov.angles = int'(f_angles[f]);
    cov.offset = (offset < 0) ? -1 : (offset > 0) ? 1 : 0;
    cov.cg_prediction.sample();
    if (bx == 0 && by == 0) cov.cg_cost.sample();
    if (f_angles[f] >= 2 && !own_lost) cov.cg_level.sample();
    if (by == 0 && f > 0 && f_ref[f - 1]) begin
      cov.previous_moved = last_row_moved[f-1];
      cov.cg_new_frame.sample();
    end
  endtask

  // The block's post must have been taken before the block leaves, and
  // posts are taken in block order. Its window is centred on the block's
  // fine-search centre.
  task automatic check_post(int f, int bx, int by, inout desc_t want);
    taken_post_t taken;
    int          b;
    int          cx;
    int          cy;
    logic [14:0] x0;
    logic [14:0] y0;
    b  = f_block16[f] ? 16 : 8;
    cx = $signed(want.centre.x);
    cy = $signed(want.centre.y);
    x0 = 15'(bx * b + cx - 3);
    y0 = 15'(by * b + cy - 3);
    want.posted = NUM_REFS'(1);
    want.handle = '0;
    if (taken_q.size() == 0) begin
      $display("ERROR frame %0d block (%0d, %0d) left with no post taken", f, bx, by);
      errors++;
      return;
    end
    taken = taken_q.pop_front();
    want.handle[0] = taken.handle;
    if (int'(taken.post.ctx) != f % NUM_CTX || taken.post.x0 != x0 || taken.post.y0 != y0 ||
        int'(taken.post.width) != b + 6 || int'(taken.post.height) != b + 6) begin
      $display("ERROR frame %0d block (%0d, %0d): post ctx %0d (%0d, %0d) %0dx%0d, want ctx %0d (%0d, %0d) %0d",
               f, bx, by, taken.post.ctx, int'($signed(taken.post.x0)),
               int'($signed(taken.post.y0)), taken.post.width, taken.post.height, f % NUM_CTX,
               int'($signed(x0)), int'($signed(y0)), b + 6);
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      desc_t      want;
      int         f;
      int         bx;
      int         by;
      int         best_x;
      int         best_y;
      int         centre_x;
      int         centre_y;
      bit         window_bad;
      longint     win_offset;
      int         bxs;
      int         bys;
      int         px;
      int         py;
      bit         lost_neighbour;
      if (sent_q.size() == 0) begin
        $display("ERROR descriptor out with none in");
        errors++;
      end else begin
        want = sent_q.pop_front();
        f    = sent_frame_q.pop_front();
        bx = int'(want.bx);
        by = int'(want.by);
        if (bx == 0 && by == 0) begin
          sticky = 1'b0;
          frame_first_out[f] = cycle;
          frame_blocks[f] = 0;
        end
        frame_last_out[f] = cycle;
        frame_blocks[f]++;
        bxs = int'(f_geom[f].blocks_x);
        bys = int'(f_geom[f].blocks_y);
        if (bx == 0 && by > 0) begin
          above_x    = row_x;
          above_y    = row_y;
          above_lost = row_lost;
        end
        want.coarse      = '0;
        want.centre      = '0;
        want.coarse_lost = 1'b0;
        want.v1_lost     = 1'b0;
        want.posted      = '0;
        want.handle      = '0;
        if (f_ref[f]) begin
          predict(bx, by, bxs, px, py, lost_neighbour);
          search_block(f, bx, by, px, py, best_x, best_y, centre_x, centre_y, window_bad,
                       win_offset);
          sticky |= window_bad;
          ref_blocks++;
          row_x[bx]    = window_bad ? 0 : best_x;
          row_y[bx]    = window_bad ? 0 : best_y;
          row_lost[bx] = window_bad;
          if (by == bys - 1 && (row_x[bx] != 0 || row_y[bx] != 0)) last_row_moved[f] = 1'b1;
          if (!window_bad && best_x == f_shift_x[f] && best_y == f_shift_y[f]) true_vectors++;
          sample_block(f, bx, by, bxs, lost_neighbour, window_bad, win_offset);
          // the coarse vector may depend on failed data only when the
          // block's own band lines failed
          if (!window_bad) begin
            want.coarse.x = vec_comp_t'(best_x);
            want.coarse.y = vec_comp_t'(best_y);
            want.centre.x = vec_comp_t'(centre_x);
            want.centre.y = vec_comp_t'(centre_y);
            if (best_x != 0 || best_y != 0) nonzero_vectors++;
            if (centre_x != 4 * best_x || centre_y != 4 * best_y) moved_centres++;
          end else begin
            want.coarse = out_desc.coarse;
            want.centre = out_desc.centre;
            lost_blocks++;
          end

          // a centre built from failed data still lies in the range
          if (absi($signed(out_desc.centre.x)) > int'(f_range[f]) ||
              absi($signed(out_desc.centre.y)) > int'(f_range[f])) begin
            $display("ERROR frame %0d block (%0d, %0d): centre (%0d, %0d) outside range %0d", f,
                     bx, by, $signed(out_desc.centre.x), $signed(out_desc.centre.y), f_range[f]);
            errors++;
          end
          if (sticky) failed_blocks++;
          want.failed[0]   = want.failed[0] | sticky;
          want.coarse_lost = window_bad;
          want.v1_lost     = window_bad;
          check_post(f, bx, by, want);
        end
        if (out_desc !== want) begin
          $display(
              "ERROR frame %0d block (%0d, %0d): out coarse (%0d, %0d) centre (%0d, %0d) failed %b lost %b%b posted %b handle %0d, want (%0d, %0d) centre (%0d, %0d) failed %b lost %b%b posted %b handle %0d%s",
              f, bx, by, int'(out_desc.coarse.x), int'(out_desc.coarse.y),
              int'(out_desc.centre.x), int'(out_desc.centre.y), out_desc.failed,
              out_desc.coarse_lost, out_desc.v1_lost, out_desc.posted, out_desc.handle[0],
              int'(want.coarse.x), int'(want.coarse.y), int'(want.centre.x),
              int'(want.centre.y), want.failed, want.coarse_lost, want.v1_lost, want.posted,
              want.handle[0],
              (out_desc.coarse == want.coarse && out_desc.centre == want.centre &&
               out_desc.failed == want.failed) ? ", or other fields" : "");
          errors++;
        end
        out_count++;
        if (want.row_last) rows_out++;
      end
    end
  end

  // Every block with a reference takes exactly one post, so none is left.
  task automatic check_posts();
    if (taken_q.size() != 0) begin
      $display("ERROR %0d posts taken with no block", taken_q.size());
      errors++;
    end
    if (posts_taken != ref_blocks) begin
      $display("ERROR %0d posts taken for %0d blocks with a reference", posts_taken, ref_blocks);
      errors++;
    end
  endtask

  // Constructed surfaces must reach every case that the range and penalty
  // allow. A clamped centre needs a range that is not a multiple of 4.
  task automatic check_cases();
    int unsigned c = (fixed_range + 3) / 4;
    for (int k = 0; k < CASES; k++) begin
      bit needed = 1'b1;
      if (k == CASE_CLAMPED) needed = c > 1 && fixed_range % 4 != 0;
      if (k == CASE_CONCAVE) needed = fixed_penalty >= 8;
      if (needed && case_count[k] == 0) begin
        $display("ERROR no block reached the case %s", case_name[k]);
        errors++;
      end
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    real         rate_sum;
    int unsigned rate_frames;
    int          rate_block;
    total_blocks = 0;
    rate_sum = 0.0;
    rate_frames = 0;
    rate_block = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    debug = $test$plusargs("debug");
    frame_gap = $test$plusargs("frame_gap");
    void'($value$plusargs("range=%d", fixed_range));
    void'($value$plusargs("penalty=%d", fixed_penalty));
    void'($value$plusargs("block16=%d", fixed_block16));
    void'($value$plusargs("depth=%d", fixed_depth));
    void'($value$plusargs("angles=%d", fixed_angles));
    void'($value$plusargs("width=%d", fixed_width));
    void'($value$plusargs("height=%d", fixed_height));
    void'($value$plusargs("columns=%d", support_columns));
    void'($urandom(seed));
    frames = 6;
    watchdog_cycles = 4_000_000;
    case (mode)
      "errors": begin
        bad_line_pct = 4;
      end
      "beat_errors": begin
        bad_line_pct = 4;
        beat_errors  = 1'b1;
      end
      "slot_fail":    slot_fail = 1'b1;
      "commit":       commit_period = 400;
      "stall": begin
        read_latency   = 150;
        req_ready_pct  = 40;
        out_ready_pct  = 30;
        post_ready_pct = 3;
      end
      "sparse": begin
        frames      = 4;
        beat_errors = 1'b1;
      end
      "wide", "full": frames = 3;
      "level":        level_step = 40;
      "surface":      frames = MAX_FRAMES;
      "perf8", "perf16", "perf8_wide", "perf16_wide": begin
        frames       = 3;
        out_gap_max  = 0;
        perf         = 1'b1;
        read_latency = 200;
      end
      default:        ;
    endcase
    for (int f = 0; f < MAX_FRAMES; f++) begin
      for (int y = 0; y < MAX_DEC_H; y++) failed_line[f][y] = 1'b0;
    end
    ctx_table   = '0;
    slot_commit = '0;
    dec_beat    = '0;
    in_desc     = '0;
    plan_frames();
    for (int f = 0; f < frames; f++)
    total_blocks += blocks_of(f_width[f], f_block16[f]) * blocks_of(f_height[f], f_block16[f]);
    $display("tb_coarse: mode %s seed %0d, %0d frames, %0d blocks", mode, seed, frames,
             total_blocks);

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    fork
      tap_frames();
      drive_frames();
      begin
        while (out_count < total_blocks && cycle < watchdog_cycles) @(posedge clk);
      end
    join_any
    while (out_count < total_blocks && cycle < watchdog_cycles) @(posedge clk);
    repeat (20) @(posedge clk);

    if (cycle >= watchdog_cycles) begin
      $display("ERROR watchdog: %0d of %0d blocks out after %0d cycles", out_count, total_blocks,
               cycle);
      errors++;
    end
    if (sent_q.size() != 0) begin
      $display("ERROR %0d descriptors still in_frame", sent_q.size());
      errors++;
    end
    check_posts();
    if (beat_q.size() != 0) begin
      $display("ERROR %0d read beats not delivered", beat_q.size());
      errors++;
    end

    $display("RESULT blocks %0d, with reference %0d, failed %0d, lost %0d, non-zero vectors %0d",
             out_count, ref_blocks, failed_blocks, lost_blocks, nonzero_vectors);
    $display("RESULT read requests %0d, beats %0d, failed bursts %0d, posts %0d",
             read_requests, read_beats, failed_bursts, posts_taken);
    $display("RESULT %0d centres moved from 4 x coarse, %0d designed profiles", moved_centres,
             design_count);
    for (int k = 0; k < CASES; k++) $display("RESULT axis case %-30s %0d", case_name[k], case_count[k]);
    if (mode == "surface") check_cases();
    if (mode == "edge") begin
      $display("RESULT %0d compensated reference samples below zero", below_zero);
      if (below_zero == 0) begin
        $display("ERROR edge mode reached no compensated reference sample below zero");
        errors++;
      end
    end
    if (mode == "level") begin
      $display("RESULT K %0d: %0d of %0d blocks with a reference at the true vector", f_angles[1],
               true_vectors, ref_blocks - lost_blocks);
    end
    for (int f = 1; f < frames; f++) begin
      if (f_ref[f] && frame_blocks[f] > 1) begin
        real rate;
        int  b;
        b    = f_block16[f] ? 16 : 8;
        rate = real'(frame_last_out[f] - frame_first_out[f]) / real'(frame_blocks[f] - 1);
        rate_sum += rate;
        rate_frames++;
        rate_block = b;
        $write("RESULT frame %0d %0dx%0d B=%0d R=%0d: %0d blocks, ", f, f_width[f], f_height[f], b,
               f_range[f], frame_blocks[f]);
        $display("%0.1f cycles per block, first block out %0d cycles after it came in", rate,
                 frame_first_out[f] - frame_first_in[f]);
        // the rate limit holds with the source, sink and memory never in the way
        if (perf && rate > 0.9 * b * b) begin
          $display("ERROR frame %0d: %0.1f cycles per block, limit %0.1f", f, rate, 0.9 * b * b);
          errors++;
        end
      end
    end
    if (perf && rate_frames > 0) begin
      $display("RESULT cycles per block at B=%0d: %0.1f over %0d frames, limit 0.9 x B x B = %0.1f",
               rate_block, rate_sum / rate_frames, rate_frames, 0.9 * rate_block * rate_block);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED, %0d errors", errors);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle == watchdog_cycles) begin
      $display("ERROR watchdog at cycle %0d: %0d blocks out, %0d rows out, %0d rows tapped, %0d frames open, %0d read requests, %0d descriptors in",
               cycle, out_count, rows_out, rows_tapped, open_frame_count, read_requests, sent_q.size());
      $display("TEST FAILED %0d errors", errors);
      $finish;
    end
  end

  // Cycles in which the sink holds a valid descriptor are left out of the
  // count without restarting it, so a unit that stops must trip it while the
  // sink's gaps recur.
  int unsigned stall_count = 0;

  always @(posedge clk) begin
    if (!rst_n || (out_valid && out_ready) || out_count >= total_blocks) stall_count <= 0;
    else if (!(out_valid && !out_ready)) stall_count <= stall_count + 1;
    if (stall_count > STALL_CYCLES) begin
      $display("ERROR watchdog: no descriptor out for %0d cycles, %0d of %0d blocks out, %0d descriptors in",
               STALL_CYCLES, out_count, total_blocks, sent_q.size());
      $display("TEST FAILED %0d errors", errors + 1);
      $fatal(1, "cycle watchdog expired");
    end
  end

  // error limit
  always @(posedge clk) begin
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED %0d errors, stopped at cycle %0d", errors, cycle);
      $fatal(1, "error limit reached");
    end
  end

endmodule

