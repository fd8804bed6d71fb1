// =============================================================================
// tb_seq_rules.svh : slot layout, commit check and context rules
// =============================================================================

// =============================================================================
// Slot layout
// =============================================================================

typedef struct {
  int unsigned     blocks_x;
  int unsigned     blocks_y;
  int unsigned     block;
  int unsigned     strips;
  int unsigned     height_pad;
  int unsigned     dec_width;
  int unsigned     dec_height;
  int unsigned     dec_stride;
  longint unsigned frame_pages;
  longint unsigned dec_pages;
  longint unsigned field_pages;
  longint unsigned slot_pages;
  longint unsigned inflight_limit;
} layout_t;

function automatic longint unsigned ceil_div(longint unsigned value, longint unsigned step);
  return (value + step - 1) / step;
endfunction

function automatic layout_t layout_of(cfg_t cfg);
  layout_t         layout;
  longint unsigned width;
  longint unsigned height;
  width                 = cfg.width;
  height                = cfg.height;
  layout.block          = cfg.block16 ? 16 : 8;
  layout.strips         = int'(ceil_div(width, 16));
  layout.height_pad     = int'(ceil_div(height, 16) * 16);
  layout.blocks_x       = int'(ceil_div(width, layout.block));
  layout.blocks_y       = int'(ceil_div(height, layout.block));
  layout.dec_width      = int'(ceil_div(width, 4));
  layout.dec_height     = int'(ceil_div(height, 4));
  layout.dec_stride     = int'(ceil_div(layout.dec_width, 16));
  layout.frame_pages    = ceil_div(longint'(layout.strips) * layout.height_pad * 32, 4096);
  layout.dec_pages      = ceil_div(longint'(layout.dec_height) * layout.dec_stride * 32, 4096);
  layout.field_pages    = ceil_div(longint'(layout.blocks_x) * layout.blocks_y * 16, 4096);
  layout.slot_pages     = layout.frame_pages + layout.dec_pages + layout.field_pages;
  layout.inflight_limit = 2 * longint'(layout.block) * width + 4096;
  return layout;
endfunction

function automatic geom_t geom_expected(cfg_t cfg);
  layout_t layout;
  geom_t   geom;
  layout              = layout_of(cfg);
  geom.blocks_x       = BX_W'(layout.blocks_x);
  geom.blocks_y       = BY_W'(layout.blocks_y);
  geom.strips         = STRIP_W'(layout.strips);
  geom.height_pad     = DIM_W'(layout.height_pad);
  geom.dec_width      = DEC_W'(layout.dec_width);
  geom.dec_height     = DEC_W'(layout.dec_height);
  geom.dec_stride     = DEC_BEAT_W'(layout.dec_stride);
  geom.dec_offset     = OFFSET_W'(layout.frame_pages);
  geom.field_offset   = OFFSET_W'(layout.frame_pages + layout.dec_pages);
  geom.slot_pages     = OFFSET_W'(layout.slot_pages);
  geom.inflight_limit = 32'(layout.inflight_limit);
  return geom;
endfunction

// =============================================================================
// Commit check
// =============================================================================

function automatic bit commit_passes(cfg_t cfg, output string why);
  layout_t         layout;
  longint unsigned base_i;
  longint unsigned base_j;
  int unsigned     max_width;
  int unsigned     max_height;
  max_width  = MAX_WIDTH < 4096 ? MAX_WIDTH : 4096;
  max_height = MAX_HEIGHT < 4096 ? MAX_HEIGHT : 4096;
  why        = "";
  if (cfg.width < 64 || cfg.width > max_width) why = $sformatf("WIDTH %0d", cfg.width);
  else if (cfg.height < 64 || cfg.height > max_height) why = $sformatf("HEIGHT %0d", cfg.height);
  else if (cfg.search_range < 4 || cfg.search_range > 16)
    why = $sformatf("RANGE %0d", cfg.search_range);
  else if (cfg.hist_depth < 1 || cfg.hist_depth > 5) why = $sformatf("HISTORY %0d", cfg.hist_depth);
  else if (cfg.weight > 256) why = $sformatf("WEIGHT %0d", cfg.weight);
  else if (cfg.angles < 1 || cfg.angles > MAX_ANGLES) why = $sformatf("ANGLES %0d", cfg.angles);
  if (why != "") return 1'b0;

  layout = layout_of(cfg);
  for (int i = 0; i < NUM_SLOTS; i++) begin
    base_i = cfg.slot_base[i];
    if (base_i + layout.slot_pages > (64'd1 << PAGE_W)) begin
      why = $sformatf("slot %0d ends above 2^40", i);
      return 1'b0;
    end
  end
  for (int i = 0; i < NUM_SLOTS; i++) begin
    for (int j = i + 1; j < NUM_SLOTS; j++) begin
      base_i = cfg.slot_base[i];
      base_j = cfg.slot_base[j];
      if (base_i < base_j + layout.slot_pages && base_j < base_i + layout.slot_pages) begin
        why = $sformatf("slots %0d and %0d overlap", i, j);
        return 1'b0;
      end
    end
  end
  return 1'b1;
endfunction

function automatic bit size_differs(cfg_t a, cfg_t b);
  return a.width != b.width || a.height != b.height || a.depth != b.depth || a.block16 != b.block16;
endfunction

function automatic bit base_differs(cfg_t a, cfg_t b);
  return a.slot_base != b.slot_base;
endfunction

// =============================================================================
// Printing and comparison
// =============================================================================

function automatic string cfg_text(cfg_t cfg);
  return $sformatf(
      "%0dx%0d depth %0d b%0d range %0d hist %0d excl %0d cut %0d pen %0d weight %0d K %0d base0 0x%0h",
      cfg.width,
      cfg.height,
      cfg.depth,
      cfg.block16 ? 16 : 8,
      cfg.search_range,
      cfg.hist_depth,
      cfg.excl_mult,
      cfg.cut_fraction,
      cfg.penalty,
      cfg.weight,
      cfg.angles,
      cfg.slot_base[0]
  );
endfunction

function automatic string cfg_diff(cfg_t got, cfg_t exp);
  if (got.width != exp.width) return $sformatf("cfg.width %0d, expected %0d", got.width, exp.width);
  if (got.height != exp.height)
    return $sformatf("cfg.height %0d, expected %0d", got.height, exp.height);
  if (got.depth != exp.depth) return $sformatf("cfg.depth %0d, expected %0d", got.depth, exp.depth);
  if (got.block16 != exp.block16)
    return $sformatf("cfg.block16 %0d, expected %0d", got.block16, exp.block16);
  if (got.search_range != exp.search_range)
    return $sformatf("cfg.search_range %0d, expected %0d", got.search_range, exp.search_range);
  if (got.hist_depth != exp.hist_depth)
    return $sformatf("cfg.hist_depth %0d, expected %0d", got.hist_depth, exp.hist_depth);
  if (got.excl_mult != exp.excl_mult)
    return $sformatf("cfg.excl_mult %0d, expected %0d", got.excl_mult, exp.excl_mult);
  if (got.cut_fraction != exp.cut_fraction)
    return $sformatf("cfg.cut_fraction %0d, expected %0d", got.cut_fraction, exp.cut_fraction);
  if (got.penalty != exp.penalty)
    return $sformatf("cfg.penalty %0d, expected %0d", got.penalty, exp.penalty);
  if (got.weight != exp.weight)
    return $sformatf("cfg.weight %0d, expected %0d", got.weight, exp.weight);
  if (got.angles != exp.angles)
    return $sformatf("cfg.angles %0d, expected %0d", got.angles, exp.angles);
  for (int s = 0; s < NUM_SLOTS; s++)
  if (got.slot_base[s] != exp.slot_base[s])
    return $sformatf(
        "cfg.slot_base[%0d] 0x%0h, expected 0x%0h", s, got.slot_base[s], exp.slot_base[s]
    );
  return "";
endfunction

function automatic string geom_diff(geom_t got, geom_t exp);
  if (got.blocks_x != exp.blocks_x)
    return $sformatf("geom.blocks_x %0d, expected %0d", got.blocks_x, exp.blocks_x);
  if (got.blocks_y != exp.blocks_y)
    return $sformatf("geom.blocks_y %0d, expected %0d", got.blocks_y, exp.blocks_y);
  if (got.strips != exp.strips)
    return $sformatf("geom.strips %0d, expected %0d", got.strips, exp.strips);
  if (got.height_pad != exp.height_pad)
    return $sformatf("geom.height_pad %0d, expected %0d", got.height_pad, exp.height_pad);
  if (got.dec_width != exp.dec_width)
    return $sformatf("geom.dec_width %0d, expected %0d", got.dec_width, exp.dec_width);
  if (got.dec_height != exp.dec_height)
    return $sformatf("geom.dec_height %0d, expected %0d", got.dec_height, exp.dec_height);
  if (got.dec_stride != exp.dec_stride)
    return $sformatf("geom.dec_stride %0d, expected %0d", got.dec_stride, exp.dec_stride);
  if (got.dec_offset != exp.dec_offset)
    return $sformatf("geom.dec_offset %0d, expected %0d", got.dec_offset, exp.dec_offset);
  if (got.field_offset != exp.field_offset)
    return $sformatf("geom.field_offset %0d, expected %0d", got.field_offset, exp.field_offset);
  if (got.slot_pages != exp.slot_pages)
    return $sformatf("geom.slot_pages %0d, expected %0d", got.slot_pages, exp.slot_pages);
  if (got.inflight_limit != exp.inflight_limit)
    return $sformatf(
        "geom.inflight_limit %0d, expected %0d", got.inflight_limit, exp.inflight_limit
    );
  return "";
endfunction

// References beyond num_refs carry no meaning, so their slots are not compared.
function automatic string ctx_diff(ctx_t got, ctx_t exp);
  string text;
  if (got.valid != exp.valid) return $sformatf("valid %0d, expected %0d", got.valid, exp.valid);
  if (got.frame != exp.frame) return $sformatf("frame %0d, expected %0d", got.frame, exp.frame);
  text = cfg_diff(got.cfg, exp.cfg);
  if (text != "") return text;
  text = geom_diff(got.geom, exp.geom);
  if (text != "") return text;
  if (got.slot != exp.slot) return $sformatf("slot %0d, expected %0d", got.slot, exp.slot);
  if (exp.cfg.angles >= 2 && got.steer != exp.steer)
    return $sformatf("steer %0d, expected %0d", got.steer, exp.steer);
  if (got.num_refs != exp.num_refs)
    return $sformatf("num_refs %0d, expected %0d", got.num_refs, exp.num_refs);
  if (got.ref_avail != exp.ref_avail)
    return $sformatf("ref_avail %b, expected %b", got.ref_avail, exp.ref_avail);
  for (int k = 0; k < int'(exp.num_refs); k++)
  if (exp.ref_avail[k] && got.ref_slot[k] != exp.ref_slot[k])
    return $sformatf("ref_slot[%0d] %0d, expected %0d", k, got.ref_slot[k], exp.ref_slot[k]);
  return "";
endfunction

function automatic string desc_text(desc_t desc);
  return $sformatf(
      "ctx %0d rowseq %0d lb_line %0d bx %0d by %0d row_last %0d frame_last %0d sum 0x%0h",
      desc.ctx,
      desc.rowseq,
      desc.lb_line,
      desc.bx,
      desc.by,
      desc.row_last,
      desc.frame_last,
      desc.block_sum
  );
endfunction
