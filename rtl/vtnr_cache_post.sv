// =============================================================================
// vtnr_cache_post.sv : window post intake and clamp
// =============================================================================

module vtnr_cache_post
  import vtnr_pkg::*;
  import vtnr_cache_pkg::*;
#(
    parameter int unsigned REF = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t [NUM_CTX-1:0] i_ctx_table,

    input  logic        i_post_valid,
    output logic        o_post_ready,
    input  cache_post_t i_post,

    // window table
    input  logic i_table_full,
    output logic o_take,

    // window walk, one per taken post and in the same order
    output logic                 o_walk_valid,
    input  logic                 i_walk_ready,
    output logic    [ CTX_W-1:0] o_walk_ctx,
    output logic    [SLOT_W-1:0] o_walk_slot,
    output window_t              o_walk_window
);

  // ===========================================================================
  // Intake
  // ===========================================================================

  logic        post_valid_r;
  cache_post_t post_r;
  logic        clamp_valid_r;
  logic        walk_valid_r;
  logic        busy;

  // one post at a time, from intake until the walker takes it
  assign busy         = post_valid_r || clamp_valid_r || walk_valid_r;
  assign o_post_ready = !busy && !i_table_full;
  assign o_take       = i_post_valid && o_post_ready;

  always_ff @(posedge i_clk) begin
    if (o_take) begin
      post_r <= i_post;
    end
  end

  // ===========================================================================
  // Clamp
  // ===========================================================================

  logic              post_ctx_valid;
  logic              post_ref_avail;
  pos_t              x_max;
  pos_t              y_max;
  pos_t              x_end;
  pos_t              y_end;
  logic [ DIM_W-1:0] x_first_r;
  logic [ DIM_W-1:0] x_last_r;
  logic [ DIM_W-1:0] y_first_r;
  logic [ DIM_W-1:0] y_last_r;
  logic [ CTX_W-1:0] ctx_r;
  logic [SLOT_W-1:0] slot_r;

  assign post_ctx_valid = i_ctx_table[post_r.ctx].valid;
  assign post_ref_avail = i_ctx_table[post_r.ctx].ref_avail[REF];
  assign x_max          = pos_t'(i_ctx_table[post_r.ctx].cfg.width) - pos_t'(1);
  assign y_max          = pos_t'(i_ctx_table[post_r.ctx].cfg.height) - pos_t'(1);
  assign x_end          = post_r.x0 + pos_t'(post_r.width) - pos_t'(1);
  assign y_end          = post_r.y0 + pos_t'(post_r.height) - pos_t'(1);

  always_ff @(posedge i_clk) begin
    if (post_valid_r) begin
      x_first_r <= clamp_pos(post_r.x0, x_max);
      x_last_r  <= clamp_pos(x_end, x_max);
      y_first_r <= clamp_pos(post_r.y0, y_max);
      y_last_r  <= clamp_pos(y_end, y_max);
      ctx_r     <= post_r.ctx;
      slot_r    <= i_ctx_table[post_r.ctx].ref_slot[REF];
    end
  end

  // ===========================================================================
  // Tile range
  // ===========================================================================

  logic    [   STRIP_W-1:0] strip_first;
  logic    [   STRIP_W-1:0] strip_last;
  logic    [   STRIP_W-1:0] strip_span;
  logic    [TILE_ROW_W-1:0] row_first;
  logic    [TILE_ROW_W-1:0] row_last;
  logic    [TILE_ROW_W-1:0] row_span;
  window_t                  window_r;
  logic    [     CTX_W-1:0] walk_ctx_r;
  logic    [    SLOT_W-1:0] walk_slot_r;

  assign strip_first = STRIP_W'(x_first_r >> 4);
  assign strip_last  = STRIP_W'(x_last_r >> 4);
  assign row_first   = TILE_ROW_W'(y_first_r >> 3);
  assign row_last    = TILE_ROW_W'(y_last_r >> 3);

  // An empty or inverted rectangle walks its first tile only.
  always_comb begin
    strip_span = (strip_last > strip_first) ? strip_last - strip_first : '0;
    row_span   = (row_last > row_first) ? row_last - row_first : '0;
    if (strip_span > STRIP_W'(WIN_STRIPS - 1)) begin
      strip_span = STRIP_W'(WIN_STRIPS - 1);
    end
    if (row_span > TILE_ROW_W'(WIN_ROWS - 1)) begin
      row_span = TILE_ROW_W'(WIN_ROWS - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (clamp_valid_r) begin
      window_r.first_strip <= strip_first;
      window_r.first_row   <= row_first;
      window_r.last_strip  <= WIN_STRIP_W'(strip_span);
      window_r.last_row    <= WIN_ROW_W'(row_span);
      walk_ctx_r           <= ctx_r;
      walk_slot_r          <= slot_r;
    end
  end

  // ===========================================================================
  // Stage valids
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_valid_r  <= 1'b0;
      clamp_valid_r <= 1'b0;
      walk_valid_r  <= 1'b0;
    end else begin
      post_valid_r  <= o_take;
      clamp_valid_r <= post_valid_r;
      if (clamp_valid_r) begin
        walk_valid_r <= 1'b1;
      end else if (i_walk_ready) begin
        walk_valid_r <= 1'b0;
      end
    end
  end

  assign o_walk_valid  = walk_valid_r;
  assign o_walk_ctx    = walk_ctx_r;
  assign o_walk_slot   = walk_slot_r;
  assign o_walk_window = window_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_post_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_post_valid && !o_post_ready |=> i_post_valid && $stable(
      i_post
  ));
  a_post_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    post_valid_r |-> post_ctx_valid && post_ref_avail);
  a_post_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    post_valid_r |-> (post_r.width != '0) && (post_r.height != '0));
  a_window_strips :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clamp_valid_r |-> (strip_last - strip_first) < STRIP_W'(WIN_STRIPS));
  a_window_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clamp_valid_r |-> (row_last - row_first) < TILE_ROW_W'(WIN_ROWS));
  a_one_post :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {post_valid_r, clamp_valid_r, walk_valid_r}
  ));
`endif

endmodule
