// =============================================================================
// vtnr_coarse_result.sv : coarse result, fine window post and output queue
// =============================================================================

module vtnr_coarse_result
  import vtnr_pkg::*;
#(
    parameter  int unsigned OUT_DEPTH   = 8,
    parameter  int unsigned FINE_MARGIN = 3,
    localparam int unsigned STEP_W      = 4,
    localparam int unsigned SUBSAMPLE_W = 3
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

    // sub-sample offset of the moved block, from the SAD table
    output logic                          o_offset_start,
    input  logic                          i_offset_valid,
    input  logic signed [SUBSAMPLE_W-1:0] i_offset_x,
    input  logic signed [SUBSAMPLE_W-1:0] i_offset_y,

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

  // clamp(4 x coarse + offset, -R, R), taken once for the post and the descriptor
  function automatic vec_comp_t clamp_centre(
      input vec_comp_t coarse, input logic signed [SUBSAMPLE_W-1:0] offset, input pos_t range);
    pos_t sum;
    sum = (pos_t'(coarse) <<< 2) + pos_t'(offset);
    if (sum > range) begin
      return vec_comp_t'(range);
    end else if (sum < -range) begin
      return vec_comp_t'(-range);
    end else begin
      return vec_comp_t'(sum);
    end
  endfunction

  // The stage holds one block until its centre is known, its post has been
  // taken and the output queue has room. The search stage is freed as the
  // block moves in, so the next search runs while the offset is found.
  logic                      out_ready;
  logic                      out_push;
  logic                      post_taken;
  logic                      first_block;
  logic        [NUM_CTX-1:0] sticky_r;
  logic                      block_failed;
  logic                      result_valid_r;
  logic                      result_ref_r;
  logic                      result_ready_r;
  logic                      result_posted_r;
  desc_t                     result_r;
  cache_post_t               post_r;
  pos_t                      range_r;
  pos_t                      block_x_r;
  pos_t                      block_y_r;
  logic                      centre_valid_r;

  assign o_move         = i_search_valid && i_search_done && !result_valid_r;
  assign o_offset_start = o_move && i_search_ref;
  assign post_taken     = o_post_valid && i_post_ready;
  assign first_block    = (i_search_desc.bx == '0) && (i_search_desc.by == '0);
  assign block_failed   = (!first_block && sticky_r[i_search_desc.ctx]) || i_search_lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r  <= 1'b0;
      result_ready_r  <= 1'b0;
      result_posted_r <= 1'b0;
      centre_valid_r  <= 1'b0;
    end else begin
      centre_valid_r <= i_offset_valid;
      if (o_move) begin
        result_valid_r  <= 1'b1;
        result_ready_r  <= !i_search_ref;
        result_posted_r <= 1'b0;
      end else begin
        if (out_push) begin
          result_valid_r <= 1'b0;
        end
        if (centre_valid_r) begin
          result_ready_r <= 1'b1;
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
      result_r.centre      <= '0;
      result_r.failed[0]   <= i_search_desc.failed[0] || block_failed;
      result_r.coarse_lost <= i_search_lost;
      result_r.v1_lost     <= i_search_lost;
      result_r.posted      <= '0;
      result_r.handle      <= '0;
      if (i_search_ref) begin
        result_r.coarse.x <= vec_comp_t'(i_best_x);
        result_r.coarse.y <= vec_comp_t'(i_best_y);
      end
      result_ref_r <= i_search_ref;
      range_r      <= i_search_range;
      block_x_r    <= i_search_block_x;
      block_y_r    <= i_search_block_y;
    end else if (i_offset_valid) begin
      result_r.centre.x <= clamp_centre(result_r.coarse.x, i_offset_x, range_r);
      result_r.centre.y <= clamp_centre(result_r.coarse.y, i_offset_y, range_r);
    end else if (post_taken) begin
      result_r.posted[0] <= 1'b1;
      result_r.handle[0] <= i_post_handle;
    end
  end

  // ===========================================================================
  // Centre and window
  // ===========================================================================

  // the fine window keeps its size, centred on the clamped centre
  always_ff @(posedge i_clk) begin
    if (o_move) begin
      post_r.ctx    <= i_search_desc.ctx;
      post_r.width  <= i_search_size;
      post_r.height <= i_search_size;
    end else if (centre_valid_r) begin
      post_r.x0 <= block_x_r + pos_t'(result_r.centre.x) - pos_t'(FINE_MARGIN);
      post_r.y0 <= block_y_r + pos_t'(result_r.centre.y) - pos_t'(FINE_MARGIN);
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
  assign o_post_valid = result_valid_r && result_ref_r && result_ready_r && !result_posted_r;
  assign o_post = post_r;
  assign out_push     = result_valid_r && result_ready_r && (!result_ref_r || result_posted_r) &&
                        out_ready;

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
  // within 2 of four times the coarse vector, or clamped to the range
  function automatic logic near_coarse(input vec_comp_t centre, input vec_comp_t coarse,
                                       input pos_t range);
    pos_t step;
    step = pos_t'(centre) - (pos_t'(coarse) <<< 2);
    return ((step <= pos_t'(2)) && (step >= -pos_t'(2))) ||
           (pos_t'(centre) == range) || (pos_t'(centre) == -range);
  endfunction

  a_no_ref_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_push && !result_ref_r |-> (result_r.coarse == '0) && (result_r.centre == '0) &&
                                  (result_r.posted == '0));
  a_offset_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_offset_valid |-> result_valid_r && result_ref_r && !result_ready_r && !centre_valid_r);
  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_offset_valid |-> (i_offset_x >= -SUBSAMPLE_W'(2)) && (i_offset_x <= SUBSAMPLE_W'(2)) &&
                       (i_offset_y >= -SUBSAMPLE_W'(2)) && (i_offset_y <= SUBSAMPLE_W'(2)));
  a_centre_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_push |-> (pos_t'(result_r.centre.x) <= range_r) &&
                 (pos_t'(result_r.centre.x) >= -range_r) &&
                 (pos_t'(result_r.centre.y) <= range_r) &&
                 (pos_t'(result_r.centre.y) >= -range_r));
  a_centre_near_coarse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push && result_ref_r |-> near_coarse(
      result_r.centre.x, result_r.coarse.x, range_r
  ) && near_coarse(
      result_r.centre.y, result_r.coarse.y, range_r
  ));
  a_post_on_centre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_post_valid |-> (post_r.x0 == block_x_r + pos_t'(result_r.centre.x) - pos_t'(FINE_MARGIN)) &&
                     (post_r.y0 == block_y_r + pos_t'(result_r.centre.y) - pos_t'(FINE_MARGIN)) &&
                     (post_r.width == post_r.height));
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
