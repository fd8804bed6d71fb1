// =============================================================================
// vtnr_warp_load.sv : source windows and current pixels of one block
// =============================================================================

module vtnr_warp_load
  import vtnr_pkg::*;
#(
    localparam int unsigned WIN_W = SEG_PIXELS * PIXEL_W + SEG_PIXELS + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t [NUM_CTX-1:0] i_ctx_table,

    // block to load
    input  logic                    i_start,
    input  logic    [    CTX_W-1:0] i_ctx,
    input  logic    [     BX_W-1:0] i_bx,
    input  logic    [     BY_W-1:0] i_by,
    input  logic    [LB_LINE_W-1:0] i_lb_line,
    input  vec_t    [ NUM_REFS-1:0] i_vec,
    input  logic    [ NUM_REFS-1:0] i_load,
    input  handle_t [ NUM_REFS-1:0] i_handle,
    output logic                    o_busy,
    output logic                    o_done,
    output logic    [ NUM_REFS-1:0] o_poison,

    // tile cache reads
    output logic       [NUM_REFS-1:0] o_cache_req_valid,
    input  logic       [NUM_REFS-1:0] i_cache_req_ready,
    output cache_req_t [NUM_REFS-1:0] o_cache_req,
    input  logic       [NUM_REFS-1:0] i_cache_rsp_valid,
    input  cache_rsp_t [NUM_REFS-1:0] i_cache_rsp,

    // line buffer reads
    output logic                 o_lb_req_valid,
    input  logic                 i_lb_req_ready,
    output lb_req_t              o_lb_req,
    input  logic                 i_lb_rsp_valid,
    input  logic    [WORD_W-1:0] i_lb_rsp_data,

    // window store writes, line 0 to B of each reference
    output logic [NUM_REFS-1:0]            o_win_we,
    output logic [NUM_REFS-1:0][      4:0] o_win_line,
    output logic [NUM_REFS-1:0][WIN_W-1:0] o_win_wdata,

    // current pixel writes, line 0 to B-1
    output logic              o_cur_we,
    output logic [       3:0] o_cur_line,
    output logic [WORD_W-1:0] o_cur_wdata
);

  localparam int unsigned COUNT_W = 5;
  localparam int unsigned HALF_W = WORD_W / 2;

  // ===========================================================================
  // Block geometry
  // ===========================================================================

  logic               block16;
  logic [  DIM_W-1:0] width;
  logic [  DIM_W-1:0] height;
  logic [    DIM_W:0] block_x;
  logic [    DIM_W:0] block_y;
  logic [    DIM_W:0] cols_left;
  logic [    DIM_W:0] lines_left;
  logic [COUNT_W-1:0] size;
  logic [COUNT_W-1:0] cols_in;
  logic [COUNT_W-1:0] lines_in;

  assign block16    = i_ctx_table[i_ctx].cfg.block16;
  assign width      = i_ctx_table[i_ctx].cfg.width;
  assign height     = i_ctx_table[i_ctx].cfg.height;
  assign size       = block16 ? COUNT_W'(16) : COUNT_W'(8);
  assign block_x    = block16 ? (DIM_W + 1)'({i_bx, 4'b0000}) : (DIM_W + 1)'({i_bx, 3'b000});
  assign block_y    = block16 ? (DIM_W + 1)'({i_by, 4'b0000}) : (DIM_W + 1)'({i_by, 3'b000});
  assign cols_left  = (DIM_W + 1)'(width) - block_x;
  assign lines_left = (DIM_W + 1)'(height) - block_y;
  assign cols_in    = (cols_left < (DIM_W + 1)'(size)) ? COUNT_W'(cols_left) : size;
  assign lines_in   = (lines_left < (DIM_W + 1)'(size)) ? COUNT_W'(lines_left) : size;

  // ===========================================================================
  // Load state
  // ===========================================================================

  logic                                 busy_r;
  logic    [    CTX_W-1:0]              ctx_r;
  logic                                 block16_r;
  logic                                 odd_block_r;
  logic    [LB_WORD_W-1:0]              word_r;
  logic    [LB_LINE_W-1:0]              lb_line_r;
  logic    [  COUNT_W-1:0]              size_r;
  logic    [  COUNT_W-1:0]              last_line_r;
  logic    [ NUM_REFS-1:0]              load_r;
  handle_t [ NUM_REFS-1:0]              handle_r;
  logic    [ NUM_REFS-1:0][  POS_W-1:0] x0_r;
  logic    [ NUM_REFS-1:0][  POS_W-1:0] y0_r;
  logic    [ NUM_REFS-1:0][COUNT_W-1:0] col_max_r;
  logic    [ NUM_REFS-1:0][COUNT_W-1:0] line_max_r;
  logic    [ NUM_REFS-1:0][COUNT_W-1:0] req_count_r;
  logic    [ NUM_REFS-1:0][COUNT_W-1:0] rsp_count_r;
  logic    [ NUM_REFS-1:0]              poison_r;
  logic    [  COUNT_W-1:0]              lb_req_count_r;
  logic    [  COUNT_W-1:0]              lb_rsp_count_r;
  logic    [ NUM_REFS-1:0]              ref_done;
  logic                                 done;

  always_comb begin
    for (int k = 0; k < NUM_REFS; k++) begin
      ref_done[k] = !load_r[k] || (rsp_count_r[k] == size_r + 1'b1);
    end
    done = busy_r && (ref_done == '1) && (lb_rsp_count_r == size_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
    end else if (done) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block16_r   <= 1'b0;
      odd_block_r <= 1'b0;
      size_r      <= '0;
      last_line_r <= '0;
      load_r      <= '0;
    end else if (i_start) begin
      block16_r   <= block16;
      odd_block_r <= i_bx[0];
      size_r      <= size;
      last_line_r <= lines_in - 1'b1;
      load_r      <= i_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      ctx_r     <= i_ctx;
      word_r    <= block16 ? LB_WORD_W'(i_bx) : LB_WORD_W'(i_bx >> 1);
      lb_line_r <= i_lb_line;
      handle_r  <= i_handle;
      for (int k = 0; k < NUM_REFS; k++) begin
        x0_r[k]       <= pos_t'(block_x) + (pos_t'(i_vec[k].x) >>> 2);
        y0_r[k]       <= pos_t'(block_y) + (pos_t'(i_vec[k].y) >>> 2);
        col_max_r[k]  <= cols_in - 1'b1 + COUNT_W'(i_vec[k].x[1:0] != 2'd0);
        line_max_r[k] <= lines_in - 1'b1 + COUNT_W'(i_vec[k].y[1:0] != 2'd0);
      end
    end
  end

  assign o_busy   = busy_r;
  assign o_done   = done;
  assign o_poison = poison_r;

  // ===========================================================================
  // Cache reads
  // ===========================================================================

  always_comb begin
    for (int k = 0; k < NUM_REFS; k++) begin
      o_cache_req_valid[k]  = busy_r && load_r[k] && (req_count_r[k] != size_r + 1'b1);
      o_cache_req[k].handle = handle_r[k];
      o_cache_req[k].ctx    = ctx_r;
      o_cache_req[k].x      = x0_r[k];
      o_cache_req[k].y      = y0_r[k] + pos_t'(req_count_r[k]);
    end
  end

  // A sample touches the block when its column and line are within reach of
  // an in-frame pixel with a non-zero weight. Samples outside the frame are
  // not part of the warp source, so their poison is ignored.
  logic [NUM_REFS-1:0] line_poison;

  always_comb begin
    for (int k = 0; k < NUM_REFS; k++) begin
      line_poison[k] = 1'b0;
      if (rsp_count_r[k] <= line_max_r[k] && !i_cache_rsp[k].line_outside) begin
        for (int u = 0; u < SEG_PIXELS; u++) begin
          if ((COUNT_W'(u) <= col_max_r[k]) && i_cache_rsp[k].poison[u] &&
              !i_cache_rsp[k].outside[u]) begin
            line_poison[k] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_count_r <= '0;
      rsp_count_r <= '0;
      poison_r    <= '0;
    end else begin
      for (int k = 0; k < NUM_REFS; k++) begin
        if (i_start) begin
          req_count_r[k] <= '0;
          rsp_count_r[k] <= '0;
          poison_r[k]    <= 1'b0;
        end else begin
          if (o_cache_req_valid[k] && i_cache_req_ready[k]) begin
            req_count_r[k] <= req_count_r[k] + 1'b1;
          end
          if (i_cache_rsp_valid[k]) begin
            rsp_count_r[k] <= rsp_count_r[k] + 1'b1;
            poison_r[k]    <= poison_r[k] || line_poison[k];
          end
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_REFS; k++) begin
      o_win_we[k] = i_cache_rsp_valid[k];
      o_win_line[k] = rsp_count_r[k];
      o_win_wdata[k] = {i_cache_rsp[k].pixels, i_cache_rsp[k].outside, i_cache_rsp[k].line_outside};
    end
  end

  // ===========================================================================
  // Line buffer reads
  // ===========================================================================

  // Lines below the frame read line H-1 in their place.
  logic [COUNT_W-1:0] lb_rel_line;
  logic [LB_LINE_W:0] lb_ring_sum;

  assign lb_rel_line = (lb_req_count_r > last_line_r) ? last_line_r : lb_req_count_r;
  assign lb_ring_sum = (LB_LINE_W + 1)'(lb_line_r) + (LB_LINE_W + 1)'(lb_rel_line);

  always_comb begin
    o_lb_req_valid = busy_r && (lb_req_count_r != size_r);
    o_lb_req.write = 1'b0;
    o_lb_req.line  = (lb_ring_sum >= (LB_LINE_W + 1)'(LB_LINES))
                     ? LB_LINE_W'(lb_ring_sum - (LB_LINE_W + 1)'(LB_LINES))
                     : LB_LINE_W'(lb_ring_sum);
    o_lb_req.word = word_r;
    o_lb_req.wdata = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_req_count_r <= '0;
      lb_rsp_count_r <= '0;
    end else if (i_start) begin
      lb_req_count_r <= '0;
      lb_rsp_count_r <= '0;
    end else begin
      if (o_lb_req_valid && i_lb_req_ready) begin
        lb_req_count_r <= lb_req_count_r + 1'b1;
      end
      if (i_lb_rsp_valid) begin
        lb_rsp_count_r <= lb_rsp_count_r + 1'b1;
      end
    end
  end

  // an 8x8 block takes its own half of the word
  assign o_cur_we = i_lb_rsp_valid;
  assign o_cur_line = lb_rsp_count_r[3:0];
  assign o_cur_wdata = block16_r ? i_lb_rsp_data
                                 : {{HALF_W{1'b0}}, odd_block_r ? i_lb_rsp_data[WORD_W-1:HALF_W]
                                                                : i_lb_rsp_data[HALF_W-1:0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_lb_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_req_valid && !i_lb_req_ready |=> $stable(
      o_lb_req
  ));
  a_lb_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lb_rsp_valid |-> busy_r && (lb_rsp_count_r < lb_req_count_r));
  a_block_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (cols_left > 0) && (lines_left > 0));
  for (genvar k = 0; k < NUM_REFS; k++) begin : g_ref_check
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cache_req_valid[k] && !i_cache_req_ready[k] |=> $stable(
        o_cache_req[k]
    ));
    a_rsp_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cache_rsp_valid[k] |-> busy_r && load_r[k] && (rsp_count_r[k] < req_count_r[k]));
    a_read_in_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cache_req_valid[k] |-> (o_cache_req[k].x == x0_r[k]) &&
                               (o_cache_req[k].y - y0_r[k] <= pos_t'(size_r)) &&
                               (col_max_r[k] <= size_r));
    a_window_bounds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> (req_count_r[k] <= size_r + 1'b1) && (col_max_r[k] < COUNT_W'(SEG_PIXELS)) &&
                 (line_max_r[k] <= size_r));
  end
`endif

endmodule
