// =============================================================================
// vtnr_fine_load.sv : fine estimator block and search-window loader
// =============================================================================

module vtnr_fine_load
  import vtnr_pkg::*;
  import vtnr_fine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t [NUM_CTX-1:0] i_ctx_table,

    // descriptors from the coarse estimator
    input  logic  i_desc_valid,
    output logic  o_desc_ready,
    input  desc_t i_desc,

    // loaded block, held until taken
    output logic                      o_done,
    input  logic                      i_take,
    output desc_t                     o_desc,
    output logic                      o_has_ref,
    output logic                      o_poison,
    output search_cfg_t               o_search,
    output logic        [ GRID_N-1:0] o_first_mask,
    output window_t                   o_window,
    output cur_block_t                o_current,
    output logic signed [LEVEL_W-1:0] o_offset,      // zero with K = 1

    // current block from the line buffer
    output logic                 o_lb_req_valid,
    input  logic                 i_lb_req_ready,
    output lb_req_t              o_lb_req,
    input  logic                 i_lb_rsp_valid,
    input  logic    [WORD_W-1:0] i_lb_rsp_data,

    // search window from cache 0
    output logic       o_cache_req_valid,
    input  logic       i_cache_req_ready,
    output cache_req_t o_cache_req,
    input  logic       i_cache_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the pixels are already clamped into the frame, so the outside flags are not read
    input  cache_rsp_t i_cache_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned ROW_W = $clog2(MAX_BLOCK);
  localparam int unsigned COUNT_W = ROW_W + 1;
  localparam int unsigned READS_W = $clog2(2 * WIN_SIDE + 1);
  localparam int unsigned ABS_SUM_W = PIXEL_W + $clog2(MAX_BLOCK);
  localparam int unsigned SUM_LANES = MAX_BLOCK;
  localparam int unsigned SUM_LANE_W = PIXEL_W + $clog2(SUM_LANES);
  localparam int unsigned LEVEL_SUM_W = SUM_W + 2;  // Sw - Sb + B^2 / 2, signed

  // ===========================================================================
  // Block setup
  // ===========================================================================

  // The descriptor and its context are registered first, and the window
  // origin, mean and line limits a cycle later, off the coarse estimator's path.
  logic                        accept;
  logic                        busy_r;
  logic                        setup_r;
  desc_t                       desc_r;
  logic                        has_ref_r;
  logic                        compensate_r;
  logic        [    DIM_W-1:0] height_r;
  search_cfg_t                 search_r;

  centre_t                     centre_x;
  centre_t                     centre_y;
  logic        [    DIM_W-1:0] block_x;
  logic        [    DIM_W-1:0] block_y;
  logic        [    DIM_W-1:0] rows_left;
  logic        [    ROW_W-1:0] last_row;
  logic        [      SUM_W:0] mean_sum;

  pos_t                        origin_x_r;
  pos_t                        origin_y_r;
  logic        [    ROW_W-1:0] last_row_r;
  logic        [LB_WORD_W-1:0] word_r;
  logic                        half_r;
  logic        [  PIXEL_W-1:0] mean_r;

  assign o_desc_ready = !busy_r;
  assign accept       = i_desc_valid && !busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      setup_r <= 1'b0;
    end else begin
      if (accept) begin
        busy_r <= 1'b1;
      end else if (i_take) begin
        busy_r <= 1'b0;
      end
      setup_r <= busy_r && !i_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      desc_r           <= i_desc;
      has_ref_r        <= i_ctx_table[i_desc.ctx].ref_avail[0];
      compensate_r     <= i_ctx_table[i_desc.ctx].cfg.angles >= ANGLES_W'(2);
      height_r         <= i_ctx_table[i_desc.ctx].cfg.height;
      search_r.block16 <= i_ctx_table[i_desc.ctx].cfg.block16;
      search_r.range   <= i_ctx_table[i_desc.ctx].cfg.search_range;
    end
  end

  // The coarse estimator has clamped the centre and posted the window around
  // it, so the centre is taken as it is.
  assign centre_x = centre_t'(desc_r.centre.x);
  assign centre_y = centre_t'(desc_r.centre.y);

  // window origin, and the block's last line inside the frame
  always_comb begin
    block_x   = search_r.block16 ? DIM_W'(desc_r.bx) << 4 : DIM_W'(desc_r.bx) << 3;
    block_y   = search_r.block16 ? DIM_W'(desc_r.by) << 4 : DIM_W'(desc_r.by) << 3;
    rows_left = height_r - DIM_W'(1) - block_y;
    if (rows_left < (search_r.block16 ? DIM_W'(15) : DIM_W'(7))) begin
      last_row = ROW_W'(rows_left);
    end else begin
      last_row = search_r.block16 ? ROW_W'(15) : ROW_W'(7);
    end
  end

  assign mean_sum = (SUM_W + 1)'(desc_r.block_sum) +
                    (search_r.block16 ? (SUM_W + 1)'(128) : (SUM_W + 1)'(32));

  always_ff @(posedge i_clk) begin
    if (busy_r && !setup_r) begin
      search_r.cx <= centre_x;
      search_r.cy <= centre_y;
      origin_x_r  <= pos_t'(block_x) + pos_t'(centre_x) - pos_t'(FINE_MARGIN_LO);
      origin_y_r  <= pos_t'(block_y) + pos_t'(centre_y) - pos_t'(FINE_MARGIN_LO);
      last_row_r  <= last_row;
      word_r      <= search_r.block16 ? LB_WORD_W'(desc_r.bx) : LB_WORD_W'(desc_r.bx >> 1);
      half_r      <= !search_r.block16 && desc_r.bx[0];
      mean_r      <= search_r.block16 ? PIXEL_W'(mean_sum >> 8) : PIXEL_W'(mean_sum >> 6);
    end
  end

  // first-round candidates, ready long before the block is taken
  logic [GRID_N-1:0] first_mask_r;

  always_ff @(posedge i_clk) begin
    first_mask_r <=
        grid_mask(full_ok(search_r.cx, search_r.range), full_ok(search_r.cy, search_r.range));
  end

  // ===========================================================================
  // Line-buffer reads
  // ===========================================================================

  logic                  lb_valid_r;
  lb_req_t               lb_req_r;
  logic    [COUNT_W-1:0] lb_sent_r;
  logic    [COUNT_W-1:0] block_lines;
  logic                  lb_more;
  logic                  lb_load;
  logic    [LB_LINE_W:0] ring_line;

  assign block_lines = search_r.block16 ? COUNT_W'(16) : COUNT_W'(8);
  assign lb_more     = setup_r && (lb_sent_r != block_lines);
  assign lb_load     = lb_more && (!lb_valid_r || i_lb_req_ready);

  // lines past the frame's last line repeat it
  always_comb begin
    logic [ROW_W-1:0] row;
    row       = (ROW_W'(lb_sent_r) > last_row_r) ? last_row_r : ROW_W'(lb_sent_r);
    ring_line = (LB_LINE_W + 1)'(desc_r.lb_line) + (LB_LINE_W + 1)'(row);
    if (ring_line >= (LB_LINE_W + 1)'(LB_LINES)) begin
      ring_line = ring_line - (LB_LINE_W + 1)'(LB_LINES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_valid_r <= 1'b0;
      lb_sent_r  <= '0;
    end else begin
      if (lb_load) begin
        lb_valid_r <= 1'b1;
      end else if (i_lb_req_ready) begin
        lb_valid_r <= 1'b0;
      end
      if (accept) begin
        lb_sent_r <= '0;
      end else if (lb_load) begin
        lb_sent_r <= lb_sent_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lb_load) begin
      lb_req_r.write <= 1'b0;
      lb_req_r.line  <= LB_LINE_W'(ring_line);
      lb_req_r.word  <= word_r;
      lb_req_r.wdata <= '0;
    end
  end

  assign o_lb_req_valid = lb_valid_r;
  assign o_lb_req       = lb_req_r;

  // ===========================================================================
  // Current block and deviation sum
  // ===========================================================================

  logic                                    line_valid_r;
  logic       [    ROW_W-1:0]              line_row_r;
  logic       [   WORD_W-1:0]              line_r;
  logic       [    ROW_W-1:0]              rsp_row_r;
  cur_line_t                               line_pixels;
  cur_block_t                              current_r;
  logic                                    abs_valid_r;
  logic       [MAX_BLOCK-1:0][PIXEL_W-1:0] abs_r;
  logic                                    sum_valid_r;
  logic       [ABS_SUM_W-1:0]              sum_r;
  logic       [    SAD_W-1:0]              dev_r;
  logic       [  COUNT_W-1:0]              dev_lines_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= 1'b0;
      rsp_row_r    <= '0;
    end else begin
      line_valid_r <= i_lb_rsp_valid;
      if (accept) begin
        rsp_row_r <= '0;
      end else if (i_lb_rsp_valid) begin
        rsp_row_r <= rsp_row_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lb_rsp_valid) begin
      line_r     <= i_lb_rsp_data;
      line_row_r <= rsp_row_r;
    end
  end

  // At 8x8 the block is one half of the word, and the unused half of the
  // line takes the mean so that it adds nothing to the deviation sum.
  always_comb begin
    for (int i = 0; i < MAX_BLOCK; i++) begin
      if (search_r.block16) begin
        line_pixels[i] = line_r[PIXEL_W*i+:PIXEL_W];
      end else if (i < TILE) begin
        line_pixels[i] = half_r ? line_r[PIXEL_W*(i+TILE)+:PIXEL_W] : line_r[PIXEL_W*i+:PIXEL_W];
      end else begin
        line_pixels[i] = mean_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (line_valid_r) begin
      current_r[line_row_r] <= line_pixels;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abs_valid_r <= 1'b0;
      sum_valid_r <= 1'b0;
    end else begin
      abs_valid_r <= line_valid_r;
      sum_valid_r <= abs_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (line_valid_r) begin
      for (int i = 0; i < MAX_BLOCK; i++) begin
        abs_r[i] <= (line_pixels[i] > mean_r) ? line_pixels[i] - mean_r : mean_r - line_pixels[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic [ABS_SUM_W-1:0] sum;
    if (abs_valid_r) begin
      sum = '0;
      for (int i = 0; i < MAX_BLOCK; i++) begin
        sum = sum + ABS_SUM_W'(abs_r[i]);
      end
      sum_r <= sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dev_lines_r <= '0;
    end else if (accept) begin
      dev_lines_r <= '0;
    end else if (sum_valid_r) begin
      dev_lines_r <= dev_lines_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      dev_r <= '0;
    end else if (sum_valid_r) begin
      dev_r <= dev_r + SAD_W'(sum_r);
    end
  end

  // ===========================================================================
  // Search-window reads
  // ===========================================================================

  logic                       cache_valid_r;
  cache_req_t                 cache_req_r;
  logic       [  READS_W-1:0] cache_sent_r;
  logic       [WIN_ROW_W-1:0] req_line_r;
  logic                       req_half_r;
  logic       [  READS_W-1:0] window_reads;
  logic                       cache_more;
  logic                       cache_load;

  assign window_reads = search_r.block16 ? READS_W'(2 * WIN_SIDE) : READS_W'(SUB_SIDE);
  assign cache_more   = setup_r && has_ref_r && (cache_sent_r != window_reads);
  assign cache_load   = cache_more && (!cache_valid_r || i_cache_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cache_valid_r <= 1'b0;
      cache_sent_r  <= '0;
      req_line_r    <= '0;
      req_half_r    <= 1'b0;
    end else begin
      if (cache_load) begin
        cache_valid_r <= 1'b1;
      end else if (i_cache_req_ready) begin
        cache_valid_r <= 1'b0;
      end
      if (accept) begin
        cache_sent_r <= '0;
        req_line_r   <= '0;
        req_half_r   <= 1'b0;
      end else if (cache_load) begin
        cache_sent_r <= cache_sent_r + 1'b1;
        if (search_r.block16 && !req_half_r) begin
          req_half_r <= 1'b1;
        end else begin
          req_half_r <= 1'b0;
          req_line_r <= req_line_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cache_load) begin
      cache_req_r.handle <= desc_r.handle[0];
      cache_req_r.ctx    <= desc_r.ctx;
      cache_req_r.x      <= origin_x_r + (req_half_r ? pos_t'(SECOND_X) : pos_t'(0));
      cache_req_r.y      <= origin_y_r + pos_t'(req_line_r);
    end
  end

  assign o_cache_req_valid = cache_valid_r;
  assign o_cache_req       = cache_req_r;

  // responses come back in request order
  logic    [  READS_W-1:0] rcv_count_r;
  logic    [WIN_ROW_W-1:0] rcv_line_r;
  logic                    rcv_half_r;
  window_t                 window_r;
  logic                    poison_r;
  logic                    rsp_poison;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rcv_count_r <= '0;
      rcv_line_r  <= '0;
      rcv_half_r  <= 1'b0;
    end else if (accept) begin
      rcv_count_r <= '0;
      rcv_line_r  <= '0;
      rcv_half_r  <= 1'b0;
    end else if (i_cache_rsp_valid) begin
      rcv_count_r <= rcv_count_r + 1'b1;
      if (search_r.block16 && !rcv_half_r) begin
        rcv_half_r <= 1'b1;
      end else begin
        rcv_half_r <= 1'b0;
        rcv_line_r <= rcv_line_r + 1'b1;
      end
    end
  end

  // The second read of a 16x16 line starts at column SECOND_X and overlaps
  // the first, and both lie wholly inside the window. At 8x8 the last three
  // pixels of a read lie outside the window and never count as poisoned.
  always_ff @(posedge i_clk) begin
    if (i_cache_rsp_valid) begin
      for (int column = 0; column < WIN_SIDE; column++) begin
        if (rcv_half_r) begin
          if (column >= SECOND_X) begin
            window_r[rcv_line_r][column] <= i_cache_rsp.pixels[column-SECOND_X];
          end
        end else if (column < SEG_PIXELS) begin
          window_r[rcv_line_r][column] <= i_cache_rsp.pixels[column];
        end
      end
    end
  end

  assign rsp_poison = search_r.block16 ? |i_cache_rsp.poison : |i_cache_rsp.poison[SUB_SIDE-1:0];

  always_ff @(posedge i_clk) begin
    if (accept) begin
      poison_r <= 1'b0;
    end else if (i_cache_rsp_valid && rsp_poison) begin
      poison_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Level offset
  // ===========================================================================

  // The central B x B samples, at window lines and columns 3 to B + 2, are
  // summed as they arrive. Columns 3 to 16 of a 16x16 line come with its
  // first read, and columns 17 and 18 with its second. The sum starts from
  // B^2 / 2 - Sb in the setup cycle, before any read is sent.
  logic                                       central_line;
  logic                                       lane_valid_r;
  logic        [  SUM_LANES-1:0][PIXEL_W-1:0] lane_r;
  logic                                       lane_sum_valid_r;
  logic        [ SUM_LANE_W-1:0]              lane_sum_r;
  logic signed [LEVEL_SUM_W-1:0]              level_sum_r;
  logic                                       level_busy;

  assign central_line = (rcv_line_r >= WIN_ROW_W'(FINE_MARGIN_LO)) &&
                        (rcv_line_r < WIN_ROW_W'(FINE_MARGIN_LO) +
                                      (search_r.block16 ? WIN_ROW_W'(16) : WIN_ROW_W'(8)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid_r     <= 1'b0;
      lane_sum_valid_r <= 1'b0;
    end else begin
      lane_valid_r     <= i_cache_rsp_valid && central_line;
      lane_sum_valid_r <= lane_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cache_rsp_valid) begin
      for (int lane = 0; lane < SUM_LANES; lane++) begin
        if (lane < SUM_LANES - 2) begin
          lane_r[lane] <= (!rcv_half_r && (search_r.block16 || (lane < TILE))) ?
              i_cache_rsp.pixels[lane+FINE_MARGIN_LO] : '0;
        end else begin
          lane_r[lane] <= rcv_half_r ? i_cache_rsp.pixels[lane+FINE_MARGIN_LO-SECOND_X] : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic [SUM_LANE_W-1:0] sum;
    if (lane_valid_r) begin
      sum = '0;
      for (int lane = 0; lane < SUM_LANES; lane++) begin
        sum = sum + SUM_LANE_W'(lane_r[lane]);
      end
      lane_sum_r <= sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (busy_r && !setup_r) begin
      level_sum_r <= (search_r.block16 ? LEVEL_SUM_W'(128) : LEVEL_SUM_W'(32)) -
                     LEVEL_SUM_W'(desc_r.block_sum);
    end else if (lane_sum_valid_r) begin
      level_sum_r <= level_sum_r + LEVEL_SUM_W'(lane_sum_r);
    end
  end

  assign level_busy = lane_valid_r || lane_sum_valid_r;

  always_comb begin
    o_offset = '0;
    if (compensate_r) begin
      o_offset = search_r.block16 ? LEVEL_W'(level_sum_r >>> 8) : LEVEL_W'(level_sum_r >>> 6);
    end
  end

  // ===========================================================================
  // Hand-over
  // ===========================================================================

  always_comb begin
    o_desc           = desc_r;
    o_desc.dev_sum   = dev_r;
    o_desc.dev_valid = 1'b1;
  end

  assign o_done = busy_r && (dev_lines_r == block_lines) &&
                  (!has_ref_r || ((rcv_count_r == window_reads) && !level_busy));

  assign o_has_ref = has_ref_r;
  assign o_poison = poison_r;
  assign o_search = search_r;
  assign o_first_mask = first_mask_r;
  assign o_window = window_r;
  assign o_current = current_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  function automatic logic in_range(input vec_comp_t value, input logic [RANGE_W-1:0] range);
    return (value <= $signed({3'b000, range})) && (value >= -$signed({3'b000, range}));
  endfunction

  a_take_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_done);
  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid && !o_desc_ready |=> i_desc_valid && $stable(
      i_desc
  ));
  a_lb_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_req_valid && !i_lb_req_ready |=> o_lb_req_valid && $stable(
      o_lb_req
  ));
  a_cache_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cache_req_valid && !i_cache_req_ready |=> o_cache_req_valid && $stable(
      o_cache_req
  ));
  a_centre_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> in_range(
      desc_r.centre.x, search_r.range
  ) && in_range(
      desc_r.centre.y, search_r.range
  ));
  a_centre_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup_r |-> (search_r.cx == centre_t'(desc_r.centre.x)) &&
                (search_r.cy == centre_t'(desc_r.centre.y)));

  // Every window read lies inside the window that the coarse estimator posted
  // around the centre, (B + 6) pixels square from the centre less three. At
  // 8x8 only the first 14 pixels of a read are used.
  pos_t posted_x0;
  pos_t posted_y0;
  pos_t posted_side;
  pos_t read_first;
  pos_t read_last;

  assign posted_x0 = pos_t'(block_x) + pos_t'(desc_r.centre.x) - pos_t'(FINE_MARGIN_LO);
  assign posted_y0 = pos_t'(block_y) + pos_t'(desc_r.centre.y) - pos_t'(FINE_MARGIN_LO);
  assign posted_side = search_r.block16 ? pos_t'(WIN_SIDE) : pos_t'(SUB_SIDE);
  assign read_first = o_cache_req.x - posted_x0;
  assign read_last   = read_first + (search_r.block16 ? pos_t'(SEG_PIXELS) : pos_t'(SUB_SIDE)) -
                       pos_t'(1);

  a_read_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cache_req_valid |-> (read_first >= 0) && (read_last < posted_side) &&
                          (o_cache_req.y >= posted_y0) &&
                          (o_cache_req.y < posted_y0 + posted_side));

  // every response belongs to the block being loaded, counted past the
  // 4-bit row so that a seventeenth response of a 16x16 block is caught
  logic [COUNT_W-1:0] rsp_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || accept) begin
      rsp_count_r <= '0;
    end else if (i_lb_rsp_valid) begin
      rsp_count_r <= rsp_count_r + 1'b1;
    end
  end

  a_lb_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lb_rsp_valid |-> busy_r && (rsp_count_r < lb_sent_r));
  a_window_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cache_req_valid |-> desc_r.posted[0] && (o_cache_req.handle == desc_r.handle[0]));
  // a read still held on the port has not been taken, so it is not answered
  a_cache_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cache_rsp_valid |-> busy_r && has_ref_r &&
                          (READS_W'(rcv_count_r) + READS_W'(cache_valid_r) < cache_sent_r));

  // the window and the block are never written once they are complete
  a_window_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !i_cache_rsp_valid);
  a_current_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> !i_lb_rsp_valid && !line_valid_r);

  // the offset is zero with K = 1, lies within the sample range and is
  // held with the block
  localparam logic signed [LEVEL_W-1:0] LEVEL_MAX = LEVEL_W'((1 << PIXEL_W) - 1);

  a_offset_k1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done && !compensate_r |-> o_offset == '0);
  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> (o_offset >= -LEVEL_MAX) && (o_offset <= LEVEL_MAX));
  a_offset_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done && !i_take |=> $stable(o_offset));
  a_level_sum_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !lane_valid_r && !lane_sum_valid_r);

  // the context of an accepted block has a legal range
  a_accept_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (i_ctx_table[i_desc.ctx].cfg.search_range >= RANGE_W'(MIN_RANGE)) &&
               (i_ctx_table[i_desc.ctx].cfg.search_range <= RANGE_W'(MAX_RANGE)));
`endif

endmodule
