// =============================================================================
// vtnr_tb_cfg.svh : random register set and frame geometry
// =============================================================================

class vtnr_tb_geom;

  int unsigned width;
  int unsigned height;
  int unsigned block;
  int unsigned strips;
  int unsigned height_pad;
  int unsigned blocks_x;
  int unsigned blocks_y;
  int unsigned dec_width;
  int unsigned dec_height;
  int unsigned dec_stride;
  int unsigned frame_pages;
  int unsigned dec_pages;
  int unsigned field_pages;
  int unsigned slot_pages;

  function new(int unsigned width, int unsigned height, bit block16);
    this.width  = width;
    this.height = height;
    block       = block16 ? 16 : 8;
    strips      = (width + 15) / 16;
    height_pad  = (height + 15) / 16 * 16;
    blocks_x    = (width + block - 1) / block;
    blocks_y    = (height + block - 1) / block;
    dec_width   = (width + 3) / 4;
    dec_height  = (height + 3) / 4;
    dec_stride  = (dec_width + 15) / 16;
    frame_pages = (strips * height_pad * 32 + 4095) / 4096;
    dec_pages   = (dec_height * dec_stride * 32 + 4095) / 4096;
    field_pages = (blocks_x * blocks_y * 16 + 4095) / 4096;
    slot_pages  = frame_pages + dec_pages + field_pages;
  endfunction

endclass

typedef enum int unsigned {
  SPATIAL_OFF,
  SPATIAL_ON,
  SPATIAL_DRAWN
} spatial_mode_e;

class vtnr_tb_cfg;

  typedef enum int {
    SIZE_SMALL,
    SIZE_SQUARE64,
    SIZE_WIDE,
    SIZE_TALL
  } size_kind_e;

  rand size_kind_e    size_kind;
  rand int unsigned   width;
  rand int unsigned   height;
  rand int unsigned   depth_code;
  rand bit            block16;
  rand int unsigned   search_range;
  rand int unsigned   hist_depth;
  rand int unsigned   excl_mult;
  rand int unsigned   cut_fraction;
  rand int unsigned   penalty;
  rand int unsigned   weight;
  rand int unsigned   slot_gap       [NUM_SLOTS];
  rand int unsigned   area_offset;

  // Weighted choices are made through uniform picks rather than dist, so that
  // an inline constraint on the chosen field can still be met.
  rand int unsigned   size_pick;
  rand int unsigned   weight_pick;

  // Spatial filter of every set drawn: off, on, or drawn with the rest. Tests
  // that measure release 1.0 figures keep it off.
  static int unsigned spatial_mode                = SPATIAL_OFF;

  // The filter settings are drawn after the rest of the set from a generator
  // of their own, so a set with the filter off, and the frames drawn after
  // it, are those of release 1.0 for the same seed.
  bit                 sp_enable                   = 1'b0;
  int unsigned        sp_strength                 = 256;
  int unsigned        sp_threshold                = 32;
  int unsigned        sp_gain                     = 64;
  static int          spatial_seed                = 0;
  static bit          spatial_seeded              = 1'b0;

  // K is set by the compounding tests, never drawn with the rest, so the sets
  // of every other test are those of release 1.1 for the same seed.
  static int unsigned default_angles              = 1;
  int unsigned        angles                      = default_angles;

  // Each set of bases is placed in its own 64 GB area of the address space,
  // so frames written under an earlier set are never overwritten by a later one.
  int unsigned        area                        = 0;
  longint unsigned    slot_base      [NUM_SLOTS];

  // ===========================================================================
  // Constraints
  // ===========================================================================

  constraint c_size_kind {
    size_pick inside {[0 : 9]};
    (size_pick <= 5) == (size_kind == SIZE_SMALL);
    (size_pick inside {[6 : 7]}) == (size_kind == SIZE_SQUARE64);
    (size_pick == 8) == (size_kind == SIZE_WIDE);
    (size_pick == 9) == (size_kind == SIZE_TALL);
  }

  constraint c_size {
    width inside {[64 : 4096]};
    height inside {[64 : 4096]};
    (size_kind == SIZE_SMALL) -> width inside {[64 : 256]} && height inside {[64 : 160]};
    (size_kind == SIZE_SQUARE64) -> width == 64 && height == 64;
    (size_kind == SIZE_WIDE) -> width inside {[1024 : 4096]} && height inside {[64 : 72]};
    (size_kind == SIZE_TALL) -> height inside {[1024 : 4096]} && width inside {[64 : 72]};
  }

  constraint c_format {
    depth_code inside {[0 : 3]};
    search_range inside {[4 : 16]};
    hist_depth inside {[1 : 5]};
    (size_kind == SIZE_SQUARE64) -> search_range == 16;
  }

  constraint c_filter {
    excl_mult inside {[0 : 255]};
    cut_fraction inside {[0 : 255]};
    penalty inside {[0 : 255]};
    weight inside {[0 : 256]};
    weight_pick inside {[0 : 7]};
    (weight_pick == 0) == (weight == 0);
    (weight_pick inside {[1 : 3]}) == (weight == 256);
  }

  constraint c_slots {
    foreach (slot_gap[i]) slot_gap[i] inside {[0 : 3]};
    area_offset inside {[0 : 255]};
  }

  // Some solvers return values bunched at the ends of each range. Uniform
  // hints drawn before each call, given as soft constraints, spread the
  // results. Any hard constraint, inline ones included, overrides them.
  int unsigned hint_size_pick;
  int unsigned hint_width;
  int unsigned hint_height;
  int unsigned hint_depth;
  int unsigned hint_range;
  int unsigned hint_history;
  int unsigned hint_excl;
  int unsigned hint_cut;
  int unsigned hint_penalty;
  int unsigned hint_weight_pick;
  int unsigned hint_weight;

  constraint c_hints {
    soft width == hint_width;
    soft height == hint_height;
    soft depth_code == hint_depth;
    soft search_range == hint_range;
    soft hist_depth == hint_history;
    soft excl_mult == hint_excl;
    soft cut_fraction == hint_cut;
    soft penalty == hint_penalty;
    soft weight == hint_weight;
    soft weight_pick == hint_weight_pick;
    soft size_pick == hint_size_pick;
  }

  function void pre_randomize();
    hint_size_pick = $urandom_range(0, 9);
    case (hint_size_pick)
      6, 7: begin
        hint_width  = 64;
        hint_height = 64;
      end
      8: begin
        hint_width  = $urandom_range(1024, 4096);
        hint_height = $urandom_range(64, 72);
      end
      9: begin
        hint_width  = $urandom_range(64, 72);
        hint_height = $urandom_range(1024, 4096);
      end
      default: begin
        hint_width  = $urandom_range(64, 256);
        hint_height = $urandom_range(64, 160);
      end
    endcase
    hint_depth       = $urandom_range(0, 3);
    hint_range       = $urandom_range(4, 16);
    hint_history     = $urandom_range(1, 5);
    hint_excl        = $urandom_range(0, 255);
    hint_cut         = $urandom_range(0, 255);
    hint_penalty     = $urandom_range(0, 255);
    hint_weight_pick = $urandom_range(0, 7);
    case (hint_weight_pick)
      0:       hint_weight = 0;
      1, 2, 3: hint_weight = 256;
      default: hint_weight = $urandom_range(1, 255);
    endcase
  endfunction

  // ===========================================================================
  // Slot bases
  // ===========================================================================

  function void post_randomize();
    place_slots();
    draw_spatial();
  endfunction

  // ===========================================================================
  // Spatial filter settings
  // ===========================================================================

  static function int unsigned spatial_pick(int unsigned low, int unsigned high);
    if (!spatial_seeded) begin
      int unsigned seed = 1;
      void'($value$plusargs("seed=%d", seed));
      spatial_seed   = int'(seed) ^ 32'h5A7A_11E5;
      spatial_seeded = 1'b1;
    end
    return low + ($unsigned($random(spatial_seed)) % (high - low + 1));
  endfunction

  // Extremes are weighted, and thresholds fall mostly within the sample range
  // of the depth, where the edge weight takes values between its ends.
  function void draw_spatial();
    int unsigned pick;
    if (spatial_mode == SPATIAL_OFF) begin
      sp_enable    = 1'b0;
      sp_strength  = 256;
      sp_threshold = 32;
      sp_gain      = 64;
      return;
    end
    sp_enable = (spatial_mode == SPATIAL_ON) || (spatial_pick(0, 1) == 1);
    pick      = spatial_pick(0, 7);
    case (pick)
      0:       sp_strength = 0;
      1, 2, 3: sp_strength = 256;
      default: sp_strength = spatial_pick(1, 255);
    endcase
    pick = spatial_pick(0, 7);
    case (pick)
      0:       sp_threshold = 0;
      1:       sp_threshold = 65535;
      default: sp_threshold = spatial_pick(1, (depth_code == 3) ? 65534 : (256 << (2 * depth_code)) - 1);
    endcase
    pick = spatial_pick(0, 7);
    case (pick)
      0:       sp_gain = 0;
      1:       sp_gain = 255;
      default: sp_gain = spatial_pick(1, 254);
    endcase
  endfunction

  // Slots are laid out in a random order with gaps of up to three pages.
  function void place_slots();
    vtnr_tb_geom     geom = new(width, height, block16);
    longint unsigned next = (longint'(area + 1) << 36) + longint'(area_offset) * 4096;
    int unsigned     order                                                            [NUM_SLOTS];

    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      slot_base[order[i]] = next;
      next += longint'(geom.slot_pages + slot_gap[i]) * 4096;
    end
  endfunction

  // Moves slot `second` so that it starts one page before the end of slot `first`.
  function void make_overlap(int first, int second);
    vtnr_tb_geom geom = new(width, height, block16);
    slot_base[second] = slot_base[first] + longint'(geom.slot_pages - 1) * 4096;
  endfunction

  // ===========================================================================
  // Conversions
  // ===========================================================================

  function vtnr_tb_cfg copy();
    vtnr_tb_cfg other = new();
    other.size_kind    = size_kind;
    other.width        = width;
    other.height       = height;
    other.depth_code   = depth_code;
    other.block16      = block16;
    other.search_range = search_range;
    other.hist_depth   = hist_depth;
    other.excl_mult    = excl_mult;
    other.cut_fraction = cut_fraction;
    other.penalty      = penalty;
    other.weight       = weight;
    other.sp_enable    = sp_enable;
    other.sp_strength  = sp_strength;
    other.sp_threshold = sp_threshold;
    other.sp_gain      = sp_gain;
    other.angles       = angles;
    other.slot_gap     = slot_gap;
    other.area_offset  = area_offset;
    other.area         = area;
    other.slot_base    = slot_base;
    return other;
  endfunction

  function int unsigned depth_bits();
    case (depth_code)
      0:       return 8;
      1:       return 10;
      2:       return 12;
      default: return 16;
    endcase
  endfunction

  function int unsigned block();
    return block16 ? 16 : 8;
  endfunction

  function logic [31:0] size_word();
    return {3'b0, 13'(height), 3'b0, 13'(width)};
  endfunction

  function logic [31:0] format_word();
    return {9'b0, 3'(angles), 1'b0, 3'(hist_depth), 3'b0, 5'(search_range), 3'b0, block16, 2'b0,
            2'(depth_code)};
  endfunction

  function logic [31:0] filter_word();
    return {8'b0, 8'(penalty), 8'(cut_fraction), 8'(excl_mult)};
  endfunction

  function logic [31:0] blend_word();
    return {23'b0, 9'(weight)};
  endfunction

  function logic [31:0] spatial_word();
    return {7'b0, 9'(sp_strength), 15'b0, sp_enable};
  endfunction

  function logic [31:0] spatial_edge_word();
    return {8'b0, 8'(sp_gain), 16'(sp_threshold)};
  endfunction

  function string describe();
    return $sformatf(
        {
          "%0dx%0d depth=%0d block=%0d range=%0d history=%0d excl=%0d cut=%0d ",
          "penalty=%0d weight=%0d spatial=%0b strength=%0d threshold=%0d gain=%0d angles=%0d"
        },
        width,
        height,
        depth_bits(),
        block(),
        search_range,
        hist_depth,
        excl_mult,
        cut_fraction,
        penalty,
        weight,
        sp_enable,
        sp_strength,
        sp_threshold,
        sp_gain,
        angles
    );
  endfunction

  static function string describe_model(vtnr_model_cfg cfg);
    if (cfg == null) return "(no set)";
    return $sformatf(
        {
          "%0dx%0d depth_code=%0d block=%0d range=%0d history=%0d excl=%0d cut=%0d ",
          "penalty=%0d weight=%0d spatial=%0b strength=%0d threshold=%0d gain=%0d angles=%0d"
        },
        cfg.width,
        cfg.height,
        cfg.depth_code,
        cfg.block16 ? 16 : 8,
        cfg.search_range,
        cfg.hist_depth,
        cfg.excl_mult,
        cfg.cut_fraction,
        cfg.penalty,
        cfg.weight,
        cfg.sp_enable,
        cfg.sp_strength,
        cfg.sp_threshold,
        cfg.sp_gain,
        cfg.angles
    );
  endfunction

endclass
