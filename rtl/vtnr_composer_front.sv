// =============================================================================
// vtnr_composer_front.sv : composer predictors, field lookups and posts
// =============================================================================

module vtnr_composer_front
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t [NUM_CTX-1:0] i_ctx_table,

    // descriptors from the fine estimator
    input  logic  i_desc_valid,
    output logic  o_desc_ready,
    input  desc_t i_desc,

    // field band
    output logic                      o_band_start,
    output logic        [FRAME_W-1:0] o_band_frame,
    output logic        [ SLOT_W-1:0] o_band_slot,
    output logic        [ ADDR_W-1:0] o_band_base,
    output logic        [  CTX_W-1:0] o_cur_ctx,
    output logic        [   BY_W-1:0] o_cur_by,
    output logic        [   BY_W-1:0] o_query_ey,
    input  logic                      i_query_ready,
    input  logic                      i_query_failed,
    output logic                      o_entry_rd,
    output logic        [   BX_W-1:0] o_entry_ex,
    /* verilator lint_off UNUSEDSIGNAL */
    // the reserved bits of a band entry are not read
    input  band_entry_t               i_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // window posts for references 2 to 4
    output logic        [NUM_REFS-2:0] o_post_valid,
    input  logic        [NUM_REFS-2:0] i_post_ready,
    output cache_post_t [NUM_REFS-2:0] o_post,
    input  handle_t     [NUM_REFS-2:0] i_post_handle,

    // blocks to the refine stage
    output logic                 o_item_valid,
    input  logic                 i_item_ready,
    output desc_t                o_item_desc,
    output vec_t  [NUM_REFS-2:0] o_item_pred
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int unsigned REFINED = NUM_REFS - 1;
  localparam int unsigned WIDE_W = VEC_W + 3;  // four times a vector component
  localparam int unsigned SUBST_W = VEC_W + 3;  // a centre component in quarter pixels

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [SUBST_W-1:0] subst_t;

  typedef enum logic [2:0] {
    ST_EVAL,
    ST_WAIT,
    ST_READ,
    ST_ISSUE,
    ST_POST
  } state_e;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  state_e                    state_r;
  logic                      desc_valid_r;
  desc_t                     desc_r;
  vec_t                      v1_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // the front reads the size, range, slots and references of a context
  ctx_t                      ctx;
  ctx_t                      ctx_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      frame_first;
  logic                      bypass;
  logic                      take;
  logic                      push;
  logic                      row_failed_now;

  // substitute v1
  logic        [NUM_CTX-1:0] row_v1_valid_r;
  vec_t        [NUM_CTX-1:0] row_v1_r;
  vec_t                      v1_in;

  // field lookup
  logic        [NUM_CTX-1:0] sticky_r;
  logic                      row_failed_r;
  logic                      field_failed_r;
  logic        [   BX_W-1:0] ex_r;
  logic        [   BY_W-1:0] ey_r;
  pos_t                      centre_x;
  pos_t                      centre_y;
  vec_t        [REFINED-1:0] pred_r;
  vec_t        [REFINED-1:0] pred;
  wide_t                     limit;

  // posts
  logic        [REFINED-1:0] refs_avail;
  logic        [REFINED-1:0] post_valid_r;
  cache_post_t [REFINED-1:0] post_r;
  logic        [REFINED-1:0] posted_r;
  handle_t     [REFINED-1:0] handle_r;

  // ===========================================================================
  // Descriptor register
  // ===========================================================================

  assign push         = o_item_valid && i_item_ready;
  assign o_desc_ready = !desc_valid_r || push;
  assign take         = i_desc_valid && o_desc_ready;
  assign ctx          = i_ctx_table[desc_r.ctx];
  assign ctx_in       = i_ctx_table[i_desc.ctx];
  assign frame_first  = (desc_r.bx == '0) && (desc_r.by == '0);
  assign bypass       = ctx.num_refs < 3'd2;
  assign refs_avail   = bypass ? '0 : ctx.ref_avail[NUM_REFS-1:1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_valid_r <= 1'b0;
    end else if (take) begin
      desc_valid_r <= 1'b1;
    end else if (push) begin
      desc_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      desc_r <= i_desc;
      v1_r   <= v1_in;
    end
  end

  // ===========================================================================
  // Substitute v1
  // ===========================================================================

  function automatic vec_comp_t clamp_v1(input subst_t value, input subst_t bound);
    if (value > bound) begin
      return VEC_W'(bound);
    end else if (value < -bound) begin
      return VEC_W'(-bound);
    end else begin
      return VEC_W'(value);
    end
  endfunction

  // A lost v1 takes the last good v1 of its row, then the fine-search centre
  // in quarter pixels, then zero. Every v1 is clamped, which leaves a fine
  // result unchanged.
  always_comb begin
    subst_t bound;
    subst_t vx;
    subst_t vy;
    bound = subst_t'({ctx_in.cfg.search_range, 2'b00});
    if (!i_desc.v1_lost) begin
      vx = subst_t'(i_desc.vec[0].x);
      vy = subst_t'(i_desc.vec[0].y);
    end else if (row_v1_valid_r[i_desc.ctx] && (i_desc.bx != '0)) begin
      vx = subst_t'(row_v1_r[i_desc.ctx].x);
      vy = subst_t'(row_v1_r[i_desc.ctx].y);
    end else if (!i_desc.coarse_lost) begin
      vx = subst_t'(i_desc.centre.x) <<< 2;
      vy = subst_t'(i_desc.centre.y) <<< 2;
    end else begin
      vx = '0;
      vy = '0;
    end
    v1_in.x = clamp_v1(vx, bound);
    v1_in.y = clamp_v1(vy, bound);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_v1_valid_r <= '0;
    end else if (take) begin
      if (!i_desc.v1_lost) begin
        row_v1_valid_r[i_desc.ctx] <= 1'b1;
      end else if (i_desc.bx == '0) begin
        row_v1_valid_r[i_desc.ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && !i_desc.v1_lost) begin
      row_v1_r[i_desc.ctx] <= i_desc.vec[0];
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // The band restarts at the first block of every frame that composes, and
  // keys its rows by frame, so the previous frame's reads need not drain.
  assign o_band_start = desc_valid_r && (state_r == ST_EVAL) && !bypass && frame_first;
  assign o_band_frame = ctx.frame;
  assign o_band_slot  = ctx.ref_slot[0];
  always_comb begin
    logic [PAGE_W-1:0] base;
    base = ctx.cfg.slot_base[0];
    for (int slot = 1; slot < NUM_SLOTS; slot++) begin
      if (ctx.ref_slot[0] == SLOT_W'(slot)) begin
        base = ctx.cfg.slot_base[slot];
      end
    end
    o_band_base = {base + PAGE_W'(ctx.geom.field_offset), PAGE_BITS'(0)};
  end

  assign o_cur_ctx      = desc_r.ctx;
  assign o_cur_by       = desc_r.by;

  assign o_query_ey     = ey_r;
  assign row_failed_now = (state_r == ST_WAIT) && i_query_ready && i_query_failed;
  assign o_entry_rd     = (state_r == ST_WAIT) && i_query_ready && !i_query_failed;
  assign o_entry_ex     = ex_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_EVAL;
    end else begin
      case (state_r)
        ST_EVAL: begin
          if (desc_valid_r) begin
            state_r <= bypass ? ST_POST : ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (i_query_ready) begin
            state_r <= ST_READ;
          end
        end
        ST_READ:  state_r <= ST_ISSUE;
        ST_ISSUE: state_r <= ST_POST;
        default: begin
          if (push) begin
            state_r <= ST_EVAL;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Field failure
  // ===========================================================================

  // A failed field row clears the flags of its own entry, and charges
  // reference 1 for the rest of the frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sticky_r <= '0;
    end else if (o_band_start) begin
      sticky_r[desc_r.ctx] <= 1'b0;
    end else if (row_failed_now) begin
      sticky_r[desc_r.ctx] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_failed_r   <= 1'b0;
      field_failed_r <= 1'b0;
    end else if (state_r == ST_EVAL) begin
      row_failed_r   <= 1'b0;
      field_failed_r <= sticky_r[desc_r.ctx] && !frame_first;
    end else if (row_failed_now) begin
      row_failed_r   <= 1'b1;
      field_failed_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Block centre
  // ===========================================================================

  function automatic pos_t clamp_centre(input pos_t value, input logic [DIM_W-1:0] size);
    if (value < 0) begin
      return '0;
    end else if (value > pos_t'(size) - pos_t'(1)) begin
      return pos_t'(size) - pos_t'(1);
    end else begin
      return value;
    end
  endfunction

  always_comb begin
    if (ctx.cfg.block16) begin
      centre_x = pos_t'({desc_r.bx, 4'b0000}) + pos_t'(8) + (pos_t'(v1_r.x) >>> 2);
      centre_y = pos_t'({desc_r.by, 4'b0000}) + pos_t'(8) + (pos_t'(v1_r.y) >>> 2);
    end else begin
      centre_x = pos_t'({desc_r.bx, 3'b000}) + pos_t'(4) + (pos_t'(v1_r.x) >>> 2);
      centre_y = pos_t'({desc_r.by, 3'b000}) + pos_t'(4) + (pos_t'(v1_r.y) >>> 2);
    end
    centre_x = clamp_centre(centre_x, ctx.cfg.width);
    centre_y = clamp_centre(centre_y, ctx.cfg.height);
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_EVAL) begin
      ex_r <= ctx.cfg.block16 ? BX_W'(centre_x >>> 4) : BX_W'(centre_x >>> 3);
      ey_r <= ctx.cfg.block16 ? BY_W'(centre_y >>> 4) : BY_W'(centre_y >>> 3);
    end
  end

  // ===========================================================================
  // Predictors
  // ===========================================================================

  function automatic vec_comp_t clamp_comp(input wide_t value, input wide_t bound);
    if (value > bound) begin
      return VEC_W'(bound);
    end else if (value < -bound) begin
      return VEC_W'(-bound);
    end else begin
      return VEC_W'(value);
    end
  endfunction

  assign limit = wide_t'({ctx.cfg.search_range, 2'b00});

  // Frame t-1's vector to its index k-2 points to frame t-k as well, so it
  // adds to v1 directly. A failed row reads as an entry with every flag clear.
  always_comb begin
    wide_t v1x;
    wide_t v1y;
    wide_t px;
    wide_t py;
    v1x = wide_t'(v1_r.x);
    v1y = wide_t'(v1_r.y);
    for (int index = 0; index < REFINED; index++) begin
      if (i_entry.valid[index] && !row_failed_r) begin
        px = v1x + wide_t'(i_entry.vec[index].x);
        py = v1y + wide_t'(i_entry.vec[index].y);
      end else begin
        px = v1x * wide_t'(index + 2);
        py = v1y * wide_t'(index + 2);
      end
      pred[index].x = clamp_comp(px, limit);
      pred[index].y = clamp_comp(py, limit);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_READ) begin
      pred_r <= pred;
    end else if (state_r == ST_EVAL) begin
      pred_r <= '0;
    end
  end

  // ===========================================================================
  // Window posts
  // ===========================================================================

  // Every present reference is posted, and each post is held until its cache
  // takes it, so the block leaves with a handle for each one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_valid_r <= '0;
    end else if (state_r == ST_ISSUE) begin
      post_valid_r <= refs_avail;
    end else begin
      post_valid_r <= post_valid_r & ~i_post_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      posted_r <= '0;
    end else if (state_r == ST_EVAL) begin
      posted_r <= '0;
    end else if (state_r == ST_ISSUE) begin
      posted_r <= refs_avail;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < REFINED; index++) begin
      if (state_r == ST_EVAL) begin
        handle_r[index] <= '0;
      end else if (post_valid_r[index] && i_post_ready[index]) begin
        handle_r[index] <= i_post_handle[index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pos_t size;
    pos_t origin_x;
    pos_t origin_y;
    pos_t low_x;
    pos_t low_y;
    pos_t high_x;
    pos_t high_y;
    size     = pos_t'(block_pixels(ctx.cfg.block16));
    origin_x = ctx.cfg.block16 ? pos_t'({desc_r.bx, 4'b0000}) : pos_t'({desc_r.bx, 3'b000});
    origin_y = ctx.cfg.block16 ? pos_t'({desc_r.by, 4'b0000}) : pos_t'({desc_r.by, 3'b000});
    for (int index = 0; index < REFINED; index++) begin
      low_x  = (pos_t'(pred_r[index].x) - pos_t'(1)) >>> 2;
      low_y  = (pos_t'(pred_r[index].y) - pos_t'(1)) >>> 2;
      high_x = (pos_t'(pred_r[index].x) + pos_t'(1)) >>> 2;
      high_y = (pos_t'(pred_r[index].y) + pos_t'(1)) >>> 2;
      if (state_r == ST_ISSUE) begin
        post_r[index].ctx    <= desc_r.ctx;
        post_r[index].x0     <= origin_x + low_x;
        post_r[index].y0     <= origin_y + low_y;
        post_r[index].width  <= 6'(high_x - low_x + size + pos_t'(1));
        post_r[index].height <= 6'(high_y - low_y + size + pos_t'(1));
      end
    end
  end

  assign o_post_valid = post_valid_r;
  assign o_post       = post_r;

  // ===========================================================================
  // Items
  // ===========================================================================

  always_comb begin
    o_item_desc = desc_r;
    if (!bypass) begin
      o_item_desc.failed[0] = desc_r.failed[0] || field_failed_r;
    end
    o_item_desc.posted[NUM_REFS-1:1] = posted_r;
    o_item_desc.handle[NUM_REFS-1:1] = handle_r;
  end

  assign o_item_valid = (state_r == ST_POST) && (post_valid_r == '0);
  assign o_item_pred  = pred_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  function automatic pos_t block_origin(input pos_t index, input logic block16);
    return block16 ? index <<< 4 : index <<< 3;
  endfunction

  // The warp reads a final vector's source, floor(v / 4) to ceil(v / 4) + B - 1
  // from the block, through this window, and the refinement moves the
  // predictor by at most one quarter pixel.
  function automatic logic covers_source(input pos_t first, input logic [5:0] size,
                                         input vec_comp_t predictor, input logic block16);
    pos_t low;
    pos_t high;
    low  = (pos_t'(predictor) - pos_t'(1)) >>> 2;
    high = (pos_t'(predictor) + pos_t'(1) + pos_t'(3)) >>> 2;
    return (first <= low) && (first + pos_t'(size) - pos_t'(1) >= high + pos_t'(block_pixels(
        block16
    )) - pos_t'(1));
  endfunction

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid && !o_desc_ready |=> i_desc_valid && $stable(
      i_desc
  ));
  a_v1_lost_charged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid && i_desc.v1_lost |-> i_desc.failed[0]);
  a_coarse_lost_v1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid && i_desc.coarse_lost |-> i_desc.v1_lost);
  a_item_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item_valid && !i_item_ready |=> o_item_valid && $stable(
      o_item_desc
  ) && $stable(
      o_item_pred
  ));
  a_item_after_posts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item_valid |-> (o_post_valid == '0)
      && (o_item_desc.posted[NUM_REFS-1:1] == refs_avail));
  a_v1_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    desc_valid_r && !bypass |->
      (wide_t'(v1_r.x) <= limit) && (wide_t'(v1_r.x) >= -limit)
      && (wide_t'(v1_r.y) <= limit) && (wide_t'(v1_r.y) >= -limit));
  a_entry_resident :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_entry_rd |-> i_query_ready && !i_query_failed);
  for (genvar index = 0; index < REFINED; index++) begin : g_post_check
    a_post_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_post_valid[index] && !i_post_ready[index] |=>
        o_post_valid[index] && $stable(
        o_post[index]
    ));
    a_post_in_block :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_post_valid[index] |-> (state_r == ST_POST) && refs_avail[index]);
    a_handle_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_post_valid[index] && i_post_ready[index] |=> handle_r[index] == $past(
        i_post_handle[index]
    ));
    a_post_covers_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_post_valid[index] |-> covers_source(
        o_post[index].x0 - block_origin(
            pos_t'(desc_r.bx), ctx.cfg.block16
        ),
        o_post[index].width,
        pred_r[index].x,
        ctx.cfg.block16
    ) && covers_source(
        o_post[index].y0 - block_origin(
            pos_t'(desc_r.by), ctx.cfg.block16
        ),
        o_post[index].height,
        pred_r[index].y,
        ctx.cfg.block16
    ));
    a_pred_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_item_valid && !bypass |->
        (wide_t'(o_item_pred[index].x) <= limit) && (wide_t'(o_item_pred[index].x) >= -limit)
        && (wide_t'(o_item_pred[index].y) <= limit) && (wide_t'(o_item_pred[index].y) >= -limit));
  end

  // context range of an offered and a held block
  a_desc_range_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid |-> ctx_in.cfg.search_range >= RANGE_W'(MIN_RANGE)
      && ctx_in.cfg.search_range <= RANGE_W'(MAX_RANGE));
  a_held_range_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    desc_valid_r |-> ctx.cfg.search_range >= RANGE_W'(MIN_RANGE)
      && ctx.cfg.search_range <= RANGE_W'(MAX_RANGE));
  a_range_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |=> ctx.cfg.search_range == $past(
      ctx_in.cfg.search_range
  ));
  a_range_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_valid_r && !push |=> $stable(
      ctx.cfg.search_range
  ));
`endif

endmodule
