// =============================================================================
// vtnr_coarse_result.sv : coarse result, fine window post and output queue
// =============================================================================

module vtnr_coarse_result
  import vtnr_pkg::*;
#(
    parameter  int unsigned OUT_DEPTH   = 8,
    parameter  int unsigned FINE_MARGIN = 3,
    localparam int unsigned STEP_W      = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // block leaving the search stage
    input  logic                     i_search_valid,
    input  logic                     i_search_done,
    input  desc_t                    i_search_desc,
    input  logic                     i_search_ref,
    input  logic                     i_search_lost,
    input  pos_t                     i_search_range,
    input  logic        [       5:0] i_search_size,
    input  pos_t                     i_search_block_x,
    input  pos_t                     i_search_block_y,
    input  logic signed [STEP_W-1:0] i_best_x,
    input  logic signed [STEP_W-1:0] i_best_y,
    output logic                     o_move,

    // descriptors to the fine estimator
    output logic  o_desc_valid,
    input  logic  i_desc_ready,
    output desc_t o_desc,

    // fine search window, posted to cache 0
    output logic        o_post_valid,
    input  logic        i_post_ready,
    output cache_post_t o_post,
    input  handle_t     i_post_handle
);

  // ===========================================================================
  // Result register
  // ===========================================================================

  // The stage holds one block until its post has been taken and the output
  // queue has room. The search stage is freed as the block moves in.
  logic                      out_ready;
  logic                      out_push;
  logic                      post_taken;
  logic                      first_block;
  logic        [NUM_CTX-1:0] sticky_r;
  logic                      block_failed;
  pos_t                      center_x;
  pos_t                      center_y;
  logic                      result_valid_r;
  logic                      result_ref_r;
  logic                      result_posted_r;
  desc_t                     result_r;
  cache_post_t               post_r;

  assign o_move       = i_search_valid && i_search_done && !result_valid_r;
  assign post_taken   = o_post_valid && i_post_ready;
  assign first_block  = (i_search_desc.bx == '0) && (i_search_desc.by == '0);
  assign block_failed = (!first_block && sticky_r[i_search_desc.ctx]) || i_search_lost;

  // fine-search centre in full pixels, clamp(4 x coarse, -R, R)
  always_comb begin
    center_x = pos_t'(i_best_x) <<< 2;
    center_y = pos_t'(i_best_y) <<< 2;
    if (center_x > i_search_range) center_x = i_search_range;
    if (center_x < -i_search_range) center_x = -i_search_range;
    if (center_y > i_search_range) center_y = i_search_range;
    if (center_y < -i_search_range) center_y = -i_search_range;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r  <= 1'b0;
      result_posted_r <= 1'b0;
    end else begin
      if (o_move) begin
        result_valid_r  <= 1'b1;
        result_posted_r <= 1'b0;
      end else begin
        if (out_push) begin
          result_valid_r <= 1'b0;
        end
        if (post_taken) begin
          result_posted_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_move) begin
      result_r             <= i_search_desc;
      result_r.coarse      <= '0;
      result_r.failed[0]   <= i_search_desc.failed[0] || block_failed;
      result_r.coarse_lost <= i_search_lost;
      result_r.v1_lost     <= i_search_lost;
      result_r.posted      <= '0;
      result_r.handle      <= '0;
      if (i_search_ref) begin
        result_r.coarse.x <= vec_comp_t'(i_best_x);
        result_r.coarse.y <= vec_comp_t'(i_best_y);
      end
      result_ref_r  <= i_search_ref;
      post_r.ctx    <= i_search_desc.ctx;
      post_r.x0     <= i_search_block_x + center_x - pos_t'(FINE_MARGIN);
      post_r.y0     <= i_search_block_y + center_y - pos_t'(FINE_MARGIN);
      post_r.width  <= i_search_size;
      post_r.height <= i_search_size;
    end else if (post_taken) begin
      result_r.posted[0] <= 1'b1;
      result_r.handle[0] <= i_post_handle;
    end
  end

  // ===========================================================================
  // Failure flags
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sticky_r <= '0;
    end else if (o_move) begin
      sticky_r[i_search_desc.ctx] <= block_failed;
    end
  end

  // ===========================================================================
  // Post and output queue
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // flow control uses the valid and ready outputs
  logic [$clog2(OUT_DEPTH + 1)-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A post is never dropped. The descriptor leaves once its post has been
  // taken, carrying the handle.
  assign o_post_valid = result_valid_r && result_ref_r && !result_posted_r;
  assign o_post       = post_r;
  assign out_push     = result_valid_r && (!result_ref_r || result_posted_r) && out_ready;

  vtnr_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (result_r),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_ready),
      .o_data (o_desc),
      .o_count(out_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_ref_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_push && !result_ref_r |-> (result_r.coarse == '0) && (result_r.posted == '0));
  a_posted_before_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_push && result_ref_r |-> result_posted_r && (result_r.posted == NUM_REFS'(1)));
  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      o_desc
  ));
  a_post_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_post_valid && !i_post_ready |=> o_post_valid && $stable(
      o_post
  ));
  c_post_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_post_valid && !i_post_ready);
`endif

endmodule
