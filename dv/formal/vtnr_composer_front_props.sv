// =============================================================================
// vtnr_composer_front_props.sv : predictor range of the composer front
// =============================================================================

module vtnr_composer_front_props
  import vtnr_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input ctx_t        [       NUM_CTX-1:0]    i_ctx_table,
    input logic                                i_desc_valid,
    input desc_t                               i_desc,
    input logic                                i_query_ready,
    input logic                                i_query_failed,
    input band_entry_t                         i_entry,
    input logic        [      NUM_REFS-2:0]    i_post_ready,
    input handle_t     [      NUM_REFS-2:0]    i_post_handle,
    input logic                                i_item_ready
);

  localparam int unsigned REFINED = NUM_REFS - 1;
  localparam int unsigned LIMIT_W = VEC_W + 1;

  typedef logic signed [LIMIT_W-1:0] limit_t;

  logic                                o_desc_ready;
  logic                                o_band_start;
  logic        [       FRAME_W-1:0]    o_band_frame;
  logic        [        SLOT_W-1:0]    o_band_slot;
  logic        [        ADDR_W-1:0]    o_band_base;
  logic        [         CTX_W-1:0]    o_cur_ctx;
  logic        [          BY_W-1:0]    o_cur_by;
  logic        [          BY_W-1:0]    o_query_ey;
  logic                                o_entry_rd;
  logic        [          BX_W-1:0]    o_entry_ex;
  logic        [      NUM_REFS-2:0]    o_post_valid;
  cache_post_t [      NUM_REFS-2:0]    o_post;
  logic                                o_item_valid;
  desc_t                               o_item_desc;
  vec_t        [      NUM_REFS-2:0]    o_item_pred;

  vtnr_composer_front u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx_table   (i_ctx_table),
      .i_desc_valid  (i_desc_valid),
      .o_desc_ready  (o_desc_ready),
      .i_desc        (i_desc),
      .o_band_start  (o_band_start),
      .o_band_frame  (o_band_frame),
      .o_band_slot   (o_band_slot),
      .o_band_base   (o_band_base),
      .o_cur_ctx     (o_cur_ctx),
      .o_cur_by      (o_cur_by),
      .o_query_ey    (o_query_ey),
      .i_query_ready (i_query_ready),
      .i_query_failed(i_query_failed),
      .o_entry_rd    (o_entry_rd),
      .o_entry_ex    (o_entry_ex),
      .i_entry       (i_entry),
      .o_post_valid  (o_post_valid),
      .i_post_ready  (i_post_ready),
      .o_post        (o_post),
      .i_post_handle (i_post_handle),
      .o_item_valid  (o_item_valid),
      .i_item_ready  (i_item_ready),
      .o_item_desc   (o_item_desc),
      .o_item_pred   (o_item_pred)
  );

  // ===========================================================================
  // Ranges of the contexts
  // ===========================================================================

  logic   [RANGE_W-1:0] offered_range;
  logic   [RANGE_W-1:0] held_range;
  logic   [RANGE_W-1:0] kept_range_r;
  logic                 kept_r;
  logic                 range_legal;
  logic                 pred_in_range;
  logic                 held_in_range;
  limit_t               item_limit;

  function automatic logic vec_within(input vec_t vec, input limit_t limit);
    return (limit_t'(vec.x) <= limit) && (limit_t'(vec.x) >= -limit) &&
        (limit_t'(vec.y) <= limit) && (limit_t'(vec.y) >= -limit);
  endfunction

  function automatic logic range_within(input logic [RANGE_W-1:0] range);
    return (range >= RANGE_W'(MIN_RANGE)) && (range <= RANGE_W'(MAX_RANGE));
  endfunction

  assign offered_range = i_ctx_table[i_desc.ctx].cfg.search_range;
  assign held_range    = i_ctx_table[u_front.desc_r.ctx].cfg.search_range;

  // The range of an offered or held block is legal, and a held block keeps
  // the range it was taken with. These are the unit's assertions
  // a_desc_range_legal, a_held_range_legal, a_range_taken and a_range_kept.
  always_ff @(posedge i_clk) begin
    kept_r       <= i_rst_n && (u_front.take || (u_front.desc_valid_r && !u_front.push));
    kept_range_r <= u_front.take ? offered_range : held_range;
  end

  assign range_legal = (!i_desc_valid || range_within(offered_range)) &&
      (!u_front.desc_valid_r || range_within(held_range)) &&
      (!kept_r || held_range == kept_range_r);

  assign item_limit = limit_t'({i_ctx_table[o_item_desc.ctx].cfg.search_range, 2'b00});

  always_comb begin
    pred_in_range = 1'b1;
    held_in_range = 1'b1;
    for (int index = 0; index < REFINED; index++) begin
      if (o_item_valid && !vec_within(o_item_pred[index], item_limit)) begin
        pred_in_range = 1'b0;
      end
      if (!vec_within(u_front.pred_r[index], item_limit)) begin
        held_in_range = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Proof form
  // ===========================================================================

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (started_r && i_rst_n) begin
      assume (range_legal);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      f_pred_in_range : assert (pred_in_range);
      // state 0 is the evaluation state, which clears the predictors
      h_pred_held : assert (held_in_range || 3'(u_front.state_r) == 3'd0);
      h_desc_held : assert (u_front.desc_valid_r || 3'(u_front.state_r) == 3'd0);
      c_pred_edge :
      cover (o_item_valid && i_ctx_table[o_item_desc.ctx].cfg.search_range == RANGE_W'(MIN_RANGE) &&
             o_item_pred[1].x == VEC_W'(4 * MIN_RANGE));
    end
  end
`else

  // ===========================================================================
  // Simulation form
  // ===========================================================================

  int unsigned failures = 0;
  int unsigned items = 0;
  int unsigned edge_preds = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && o_item_valid && i_item_ready) begin
      items <= items + 1;
      for (int index = 0; index < REFINED; index++) begin
        if (limit_t'(o_item_pred[index].x) == item_limit ||
            limit_t'(o_item_pred[index].y) == -item_limit) begin
          edge_preds <= edge_preds + 1;
        end
      end
    end
  end

  m_range_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_legal)
  else fail("testbench set a range outside 4 to 16 or changed a held one");

  a_pred_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pred_in_range)
  else fail("predictor outside the range of its context");

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("ERROR composer front time %0t: %s", $time, what);
    end
  endfunction
`endif

endmodule
