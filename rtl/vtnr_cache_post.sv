// =============================================================================
// vtnr_cache_post.sv : window post queue and tile walker
// =============================================================================

module vtnr_cache_post
  import vtnr_pkg::*;
#(
    parameter int unsigned REF = 0,
    localparam int unsigned TILE_ROW_W = $clog2(MAX_HEIGHT / TILE_LINES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t [NUM_CTX-1:0] i_ctx_table,

    // posts, estimator on 0 and warp on 1
    input  logic        [1:0] i_post_valid,
    output logic        [1:0] o_post_ready,
    input  cache_post_t [1:0] i_post,

    // one tile of the current window
    output logic                  o_tile_valid,
    output logic                  o_tile_source,
    output logic [     CTX_W-1:0] o_tile_ctx,
    output logic [    SLOT_W-1:0] o_tile_slot,
    output logic [   STRIP_W-1:0] o_tile_strip,
    output logic [TILE_ROW_W-1:0] o_tile_row,
    output logic [      BY_W-1:0] o_tile_block_row,
    input  logic                  i_tile_done
);

  localparam int unsigned POS_W = DIM_W + 2;

  typedef logic signed [POS_W-1:0] pos_t;

  // ===========================================================================
  // Post queues
  // ===========================================================================

  logic        [1:0]      head_valid;
  logic        [1:0]      head_pop;
  cache_post_t [1:0]      head;

  /* verilator lint_off UNUSEDSIGNAL */
  // flow control uses the ready outputs
  logic        [1:0][1:0] head_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < 2; s++) begin : g_queue
    vtnr_fifo #(
        .WIDTH($bits(cache_post_t)),
        .DEPTH(2)
    ) u_post_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_post_valid[s]),
        .o_ready(o_post_ready[s]),
        .i_data (i_post[s]),
        .o_valid(head_valid[s]),
        .i_ready(head_pop[s]),
        .o_data (head[s]),
        .o_count(head_count[s])
    );
  end

  // ===========================================================================
  // Window to tile range
  // ===========================================================================

  function automatic logic [DIM_W-1:0] clamp_pos(input pos_t value, input pos_t limit);
    logic [DIM_W-1:0] clamped;
    if (value < 0) begin
      clamped = '0;
    end else if (value > limit) begin
      clamped = DIM_W'(limit);
    end else begin
      clamped = DIM_W'(value);
    end
    return clamped;
  endfunction

  logic                    walk_valid_r;
  logic                    take_any;
  logic                    take_source;
  logic                    last_source_r;
  cache_post_t             post;
  logic                    post_ctx_valid;
  logic                    post_ref_avail;
  pos_t                    x_max;
  pos_t                    y_max;
  logic        [DIM_W-1:0] x_first;
  logic        [DIM_W-1:0] x_last;
  logic        [DIM_W-1:0] y_first;
  logic        [DIM_W-1:0] y_last;
  logic                    post_usable;

  // alternate between the sources when both wait
  always_comb begin
    take_source = head_valid[1] && (!head_valid[0] || !last_source_r);
    take_any    = !walk_valid_r && (head_valid[0] || head_valid[1]);
    head_pop    = '0;
    if (take_any) begin
      head_pop[take_source] = 1'b1;
    end
  end

  assign post = head[take_source];
  assign post_ctx_valid = i_ctx_table[post.ctx].valid;
  assign post_ref_avail = i_ctx_table[post.ctx].ref_avail[REF];
  assign x_max = pos_t'(i_ctx_table[post.ctx].cfg.width) - pos_t'(1);
  assign y_max = pos_t'(i_ctx_table[post.ctx].cfg.height) - pos_t'(1);
  assign x_first = clamp_pos(post.x0, x_max);
  assign x_last = clamp_pos(post.x0 + pos_t'(post.width) - pos_t'(1), x_max);
  assign y_first = clamp_pos(post.y0, y_max);
  assign y_last = clamp_pos(post.y0 + pos_t'(post.height) - pos_t'(1), y_max);
  assign post_usable = post_ctx_valid && post_ref_avail && (post.width != '0) &&
                       (post.height != '0);

  // ===========================================================================
  // Walker
  // ===========================================================================

  logic [     CTX_W-1:0] walk_ctx_r;
  logic [    SLOT_W-1:0] walk_slot_r;
  logic                  walk_block16_r;
  logic [   STRIP_W-1:0] strip_first_r;
  logic [   STRIP_W-1:0] strip_last_r;
  logic [TILE_ROW_W-1:0] row_last_r;
  logic [   STRIP_W-1:0] strip_r;
  logic [TILE_ROW_W-1:0] row_r;
  logic                  walk_end;

  assign walk_end = (strip_r == strip_last_r) && (row_r == row_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r  <= 1'b0;
      last_source_r <= 1'b0;
    end else begin
      if (take_any) begin
        walk_valid_r  <= post_usable;
        last_source_r <= take_source;
      end else if (walk_valid_r && i_tile_done && walk_end) begin
        walk_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_any) begin
      walk_ctx_r     <= post.ctx;
      walk_slot_r    <= i_ctx_table[post.ctx].ref_slot[REF];
      walk_block16_r <= i_ctx_table[post.ctx].cfg.block16;
      strip_first_r  <= STRIP_W'(x_first >> 4);
      strip_last_r   <= STRIP_W'(x_last >> 4);
      row_last_r     <= TILE_ROW_W'(y_last >> 3);
      strip_r        <= STRIP_W'(x_first >> 4);
      row_r          <= TILE_ROW_W'(y_first >> 3);
    end else if (walk_valid_r && i_tile_done) begin
      if (strip_r == strip_last_r) begin
        strip_r <= strip_first_r;
        row_r   <= row_r + 1'b1;
      end else begin
        strip_r <= strip_r + 1'b1;
      end
    end
  end

  assign o_tile_valid     = walk_valid_r;
  assign o_tile_source    = last_source_r;
  assign o_tile_ctx       = walk_ctx_r;
  assign o_tile_slot      = walk_slot_r;
  assign o_tile_strip     = strip_r;
  assign o_tile_row       = row_r;
  assign o_tile_block_row = walk_block16_r ? BY_W'(row_r >> 1) : BY_W'(row_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_done_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tile_done |-> walk_valid_r);
  a_window_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_valid_r |-> (strip_r >= strip_first_r) && (strip_r <= strip_last_r) &&
                     (row_r <= row_last_r));
  a_post_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_post_valid[1] && !o_post_ready[1] |=> i_post_valid[1] && $stable(
      i_post[1]
  ));
`endif

endmodule
