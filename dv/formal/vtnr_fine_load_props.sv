// =============================================================================
// vtnr_fine_load_props.sv : centre, window reads and hand-over of the fine loader
// =============================================================================

module vtnr_fine_load_props
  import vtnr_pkg::*;
  import vtnr_fine_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input ctx_t       [NUM_CTX-1:0] i_ctx_table,
    input logic                    i_desc_valid,
    input desc_t                   i_desc,
    input logic                    i_take,
    input logic                    i_lb_req_ready,
    input logic                    i_lb_rsp_valid,
    input logic       [ WORD_W-1:0] i_lb_rsp_data,
    input logic                    i_cache_req_ready,
    input logic                    i_cache_rsp_valid,
    input cache_rsp_t              i_cache_rsp
);

  logic                     o_desc_ready;
  logic                     o_done;
  desc_t                    o_desc;
  logic                     o_has_ref;
  logic                     o_poison;
  search_cfg_t              o_search;
  logic        [GRID_N-1:0] o_first_mask;
  window_t                  o_window;
  cur_block_t               o_current;
  logic signed [LEVEL_W-1:0] o_offset;
  logic                     o_lb_req_valid;
  lb_req_t                  o_lb_req;
  logic                     o_cache_req_valid;
  cache_req_t               o_cache_req;

  vtnr_fine_load u_load (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx_table      (i_ctx_table),
      .i_desc_valid     (i_desc_valid),
      .o_desc_ready     (o_desc_ready),
      .i_desc           (i_desc),
      .o_done           (o_done),
      .i_take           (i_take),
      .o_desc           (o_desc),
      .o_has_ref        (o_has_ref),
      .o_poison         (o_poison),
      .o_search         (o_search),
      .o_first_mask     (o_first_mask),
      .o_window         (o_window),
      .o_current        (o_current),
      .o_offset         (o_offset),
      .o_lb_req_valid   (o_lb_req_valid),
      .i_lb_req_ready   (i_lb_req_ready),
      .o_lb_req         (o_lb_req),
      .i_lb_rsp_valid   (i_lb_rsp_valid),
      .i_lb_rsp_data    (i_lb_rsp_data),
      .o_cache_req_valid(o_cache_req_valid),
      .i_cache_req_ready(i_cache_req_ready),
      .o_cache_req      (o_cache_req),
      .i_cache_rsp_valid(i_cache_rsp_valid),
      .i_cache_rsp      (i_cache_rsp)
  );

  // ===========================================================================
  // Search settings of the loaded block
  // ===========================================================================

  logic [RANGE_W-1:0] block_range_r;
  logic               accept_legal;
  logic               take_legal;
  logic               centre_match;
  logic               mask_match;
  logic               settled_r;

  logic               centre_legal;
  logic               read_in_window;
  logic               block_single_r;
  logic               offset_single;
  logic               level_complete;

  function automatic logic in_range(input vec_comp_t value, input logic [RANGE_W-1:0] range);
    return (value <= $signed({3'b000, range})) && (value >= -$signed({3'b000, range}));
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_desc_valid && o_desc_ready) begin
      block_range_r <= i_ctx_table[i_desc.ctx].cfg.search_range;
      block_single_r <= i_ctx_table[i_desc.ctx].cfg.angles < ANGLES_W'(2);
    end
  end

  // with one angle the level offset of a loaded block is zero, and a block
  // is handed over only once its window sum is complete
  assign offset_single = !(o_done && block_single_r) || o_offset == '0;
  assign level_complete = !o_done || (!u_load.lane_valid_r && !u_load.lane_sum_valid_r);

  // the centre of an accepted block lies within its range, as the coarse
  // estimator clamps it
  assign centre_legal = !(i_desc_valid && o_desc_ready) || (
      in_range(i_desc.centre.x, i_ctx_table[i_desc.ctx].cfg.search_range) &&
      in_range(i_desc.centre.y, i_ctx_table[i_desc.ctx].cfg.search_range));

  // the context of an accepted block has a range of 4 to 16, and the block
  // starts inside the largest frame
  assign accept_legal = !(i_desc_valid && o_desc_ready) || (
      i_ctx_table[i_desc.ctx].cfg.search_range >= RANGE_W'(MIN_RANGE) &&
      i_ctx_table[i_desc.ctx].cfg.search_range <= RANGE_W'(MAX_RANGE) &&
      32'(i_desc.bx) * 32'(block_pixels(i_ctx_table[i_desc.ctx].cfg.block16)) < MAX_WIDTH &&
      32'(i_desc.by) * 32'(block_pixels(i_ctx_table[i_desc.ctx].cfg.block16)) < MAX_HEIGHT);

  assign take_legal = !i_take || o_done;

  // responses answer requests of the block in hand
  localparam int unsigned ROW_COUNT_W = $clog2(MAX_BLOCK) + 1;

  logic [ROW_COUNT_W-1:0] lb_rsp_count_r;
  logic                   lb_rsp_legal;
  logic                   cache_rsp_legal;
  logic                   done_settled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_desc_valid && o_desc_ready)) begin
      lb_rsp_count_r <= '0;
    end else if (i_lb_rsp_valid) begin
      lb_rsp_count_r <= lb_rsp_count_r + 1'b1;
    end
  end

  assign lb_rsp_legal = !i_lb_rsp_valid || (u_load.busy_r && lb_rsp_count_r < u_load.lb_sent_r);
  // a read held on the port has not been taken, so it is not answered yet
  assign cache_rsp_legal = !i_cache_rsp_valid || (u_load.busy_r && u_load.has_ref_r &&
      32'(u_load.rcv_count_r) + 32'(u_load.cache_valid_r) < 32'(u_load.cache_sent_r));

  // a block is handed over only with its centre and first mask in place
  assign done_settled = !o_done || (u_load.setup_r && settled_r);

  // Once the block is set up, the centre is the descriptor's own, and a
  // cycle later the first mask follows it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 1'b0;
    end else begin
      settled_r <= u_load.busy_r && u_load.setup_r && !i_take;
    end
  end

  assign centre_match = !(u_load.busy_r && u_load.setup_r) || (
      o_search.range == block_range_r &&
      o_search.cx == CENTRE_W'(o_desc.centre.x) &&
      o_search.cy == CENTRE_W'(o_desc.centre.y));

  // line and half of the read held on the port, the last one sent
  logic [31:0] held_line;
  logic        held_half;

  always_comb begin
    logic [31:0] index;
    index     = 32'(u_load.cache_sent_r) - 32'd1;
    held_line = u_load.search_r.block16 ? index / 2 : index;
    held_half = u_load.search_r.block16 && index[0];
  end

  // Every window read lies inside the window posted around the centre,
  // B + 6 pixels square from the centre less three, of which an 8x8 read
  // uses its first 14 pixels.
  always_comb begin
    pos_t block_x;
    pos_t block_y;
    pos_t first_x;
    pos_t first_y;
    pos_t side;
    pos_t used;
    block_x = o_search.block16 ? pos_t'(o_desc.bx) <<< 4 : pos_t'(o_desc.bx) <<< 3;
    block_y = o_search.block16 ? pos_t'(o_desc.by) <<< 4 : pos_t'(o_desc.by) <<< 3;
    first_x = block_x + pos_t'(o_desc.centre.x) - pos_t'(FINE_MARGIN_LO);
    first_y = block_y + pos_t'(o_desc.centre.y) - pos_t'(FINE_MARGIN_LO);
    side    = o_search.block16 ? pos_t'(WIN_SIDE) : pos_t'(SUB_SIDE);
    used    = o_search.block16 ? pos_t'(SEG_PIXELS) : pos_t'(SUB_SIDE);
    read_in_window = !(u_load.busy_r && o_cache_req_valid) || (
        o_cache_req.x >= first_x && o_cache_req.x + used <= first_x + side &&
        o_cache_req.y >= first_y && o_cache_req.y < first_y + side);
  end

  assign mask_match = !(settled_r && u_load.busy_r) ||
      o_first_mask == grid_mask(full_ok(o_search.cx, o_search.range),
                                full_ok(o_search.cy, o_search.range));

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
    if (i_rst_n) begin
      assume (accept_legal);
      assume (centre_legal);
      assume (take_legal);
      assume (lb_rsp_legal);
      assume (cache_rsp_legal);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      f_centre_taken : assert (centre_match);
      f_read_in_window : assert (read_in_window);
      f_first_mask : assert (mask_match);
      f_done_settled : assert (done_settled);
      f_offset_single : assert (offset_single);
      f_level_complete : assert (level_complete);
      if (u_load.busy_r) begin
        h_single : assert (u_load.compensate_r == !block_single_r);
      end
      if (u_load.busy_r) begin
        h_range : assert (u_load.search_r.range == block_range_r);
      end
      h_setup : assert (!u_load.setup_r || u_load.busy_r);
      h_settled : assert (!settled_r || u_load.setup_r || !u_load.busy_r);

      // lines in the deviation pipeline, counted against the responses
      h_idle_quiet :
      assert (u_load.busy_r || (!u_load.line_valid_r && !u_load.abs_valid_r && !u_load.sum_valid_r));
      if (u_load.busy_r) begin
        h_lines :
        assert (32'(u_load.dev_lines_r) + 32'(u_load.line_valid_r) + 32'(u_load.abs_valid_r) +
                32'(u_load.sum_valid_r) == 32'(lb_rsp_count_r));
        h_sent : assert (lb_rsp_count_r <= u_load.lb_sent_r &&
                         u_load.lb_sent_r <= u_load.block_lines);
      end
      if (u_load.busy_r && u_load.lb_sent_r != '0) begin
        h_sent_settled : assert (u_load.setup_r && settled_r);
      end

      // window read counters, and the read held on the port
      h_read_idle : assert (u_load.busy_r || !u_load.cache_valid_r);
      if (u_load.busy_r) begin
        h_reads_sent : assert (u_load.cache_sent_r <= u_load.window_reads);
        h_reads_ref : assert (u_load.has_ref_r || (u_load.cache_sent_r == '0 && !u_load.cache_valid_r));
        h_reads_answered :
        assert (32'(u_load.rcv_count_r) + 32'(u_load.cache_valid_r) <= 32'(u_load.cache_sent_r));
        h_read_count :
        assert (u_load.search_r.block16 ?
                (32'(u_load.req_line_r) == 32'(u_load.cache_sent_r) / 2 &&
                 u_load.req_half_r == u_load.cache_sent_r[0]) :
                (32'(u_load.req_line_r) == 32'(u_load.cache_sent_r) && !u_load.req_half_r));
      end
      if (u_load.busy_r && u_load.setup_r) begin
        h_origin :
        assert (u_load.origin_x_r == pos_t'(u_load.block_x) + pos_t'(o_desc.centre.x) -
                                     pos_t'(FINE_MARGIN_LO) &&
                u_load.origin_y_r == pos_t'(u_load.block_y) + pos_t'(o_desc.centre.y) -
                                     pos_t'(FINE_MARGIN_LO));
      end
      if (u_load.busy_r && u_load.cache_valid_r) begin
        h_read_held :
        assert (u_load.cache_sent_r != '0 && u_load.setup_r &&
                o_cache_req.y == u_load.origin_y_r + pos_t'(held_line) &&
                o_cache_req.x == u_load.origin_x_r + (held_half ? pos_t'(SECOND_X) : pos_t'(0)));
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      c_centre_at_range :
      cover (settled_r && u_load.busy_r && o_search.cx == CENTRE_W'(o_search.range) &&
             o_search.range == RANGE_W'(MIN_RANGE));
      c_read_at_edge : cover (o_cache_req_valid && o_search.cy == -CENTRE_W'(o_search.range));
      c_handover : cover (o_done && i_take);
      c_level_line : cover (u_load.compensate_r && u_load.lane_sum_valid_r && u_load.lane_sum_r != '0);
    end
  end
`else

  // ===========================================================================
  // Simulation form
  // ===========================================================================

  int unsigned failures = 0;

  m_accept_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_legal)
  else fail("testbench gave a block whose range lies outside 4 to 16");

  m_lb_rsp_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lb_rsp_legal)
  else fail("testbench answered a line read that was not requested");

  m_cache_rsp_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cache_rsp_legal)
  else fail("testbench answered a window read that was not requested");

  m_take_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_legal)
  else fail("testbench took a block that was not loaded");

  m_centre_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) centre_legal)
  else fail("testbench gave a block whose centre lies outside its range");

  a_centre_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) centre_match)
  else fail("centre differs from the descriptor's centre");

  a_read_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_in_window)
  else fail("window read outside the posted window");

  a_first_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mask_match)
  else fail("first mask differs from the centre and range");

  a_done_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_settled)
  else fail("block handed over before its setup settled");

  a_offset_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offset_single)
  else fail("level offset is not zero with one angle");

  a_level_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_complete)
  else fail("block handed over before its window sum was complete");

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("ERROR fine load time %0t: %s", $time, what);
    end
  endfunction
`endif

endmodule
