// =============================================================================
// vtnr_fine_search.sv : three-round fine search over one window
// =============================================================================

module vtnr_fine_search
  import vtnr_pkg::*;
  import vtnr_fine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // next block, copied into the active buffers when started
    input logic                      i_start,
    input search_cfg_t               i_search,
    input logic        [ GRID_N-1:0] i_first_mask,
    input window_t                   i_window,
    input cur_block_t                i_current,
    input logic signed [LEVEL_W-1:0] i_offset,

    // every candidate of the block in hand has been issued
    output logic o_idle,

    // winner of each block, in block order
    output logic             o_result_valid,
    output vec_t             o_result_vec,
    output logic [SAD_W-1:0] o_result_sad
);

  localparam int unsigned GRID_W = $clog2(GRID_N);
  localparam int unsigned QUAD_W = 2;

  // ===========================================================================
  // Active buffers
  // ===========================================================================

  window_t                   window_r;
  cur_block_t                current_r;
  search_cfg_t               cfg_r;
  logic signed [LEVEL_W-1:0] offset_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      window_r  <= i_window;
      current_r <= i_current;
      cfg_r     <= i_search;
      offset_r  <= i_offset;
    end
  end

  // ===========================================================================
  // Candidate generator
  // ===========================================================================

  logic                  active_r;
  logic                  waiting_r;
  logic    [        1:0] round_r;
  logic    [ GRID_N-1:0] mask_r;
  vec_t                  base_r;
  logic    [ QUAD_W-1:0] quad_r;
  logic                  first_r;
  logic                  round_done_r;
  vec_t                  best_vec_r;
  logic    [   GRID-1:0] best_half_x_r;
  logic    [   GRID-1:0] best_half_y_r;
  logic    [   GRID-1:0] best_quarter_x_r;
  logic    [   GRID-1:0] best_quarter_y_r;

  logic                  issue;
  logic                  block16;
  logic    [RANGE_W-1:0] range;
  centre_t               centre_x;
  centre_t               centre_y;
  logic    [        1:0] round;
  logic    [ GRID_N-1:0] mask;
  vec_t                  base;
  logic    [        2:0] step;
  logic                  first;
  logic    [ GRID_W-1:0] pick;
  logic    [        2:0] pick_row;
  logic    [        2:0] pick_column;
  logic    [ GRID_N-1:0] mask_left;
  logic                  slice_last;
  logic                  round_last;
  logic                  block_last;
  vec_t                  vec;

  // The first candidate of a new block is chosen in its start cycle and
  // registered at the edge that copies its buffers, so it follows the last
  // candidate of the previous block without a gap.
  always_comb begin
    block16  = i_start ? i_search.block16 : cfg_r.block16;
    range    = i_start ? i_search.range : cfg_r.range;
    centre_x = i_start ? i_search.cx : cfg_r.cx;
    centre_y = i_start ? i_search.cy : cfg_r.cy;
    first    = i_start || first_r;

    if (i_start) begin
      round  = 2'd0;
      base.x = VEC_W'(centre_x) <<< 2;
      base.y = VEC_W'(centre_y) <<< 2;
      mask   = i_first_mask;
    end else if (waiting_r) begin
      round = round_r + 2'd1;
      base  = best_vec_r;
      if (round_r == 2'd0) begin
        mask = grid_mask(best_half_x_r, best_half_y_r);
      end else begin
        mask = grid_mask(best_quarter_x_r, best_quarter_y_r);
      end
      mask[GRID_N/2] = 1'b0;
    end else begin
      round = round_r;
      base  = base_r;
      mask  = mask_r;
    end

    case (round)
      2'd0:    step = 3'd4;
      2'd1:    step = 3'd2;
      default: step = 3'd1;
    endcase
  end

  assign issue = i_start || (active_r && (!waiting_r || round_done_r));

  // first set bit of the mask, in raster order
  always_comb begin
    pick        = '0;
    pick_row    = '0;
    pick_column = '0;
    for (int row = GRID - 1; row >= 0; row--) begin
      for (int column = GRID - 1; column >= 0; column--) begin
        if (mask[row*GRID+column]) begin
          pick        = GRID_W'(row * GRID + column);
          pick_row    = 3'(row);
          pick_column = 3'(column);
        end
      end
    end
  end

  always_comb begin
    vec.x = VEC_W'(wide_vec_t'(base.x) +
                   (wide_vec_t'(pick_column) - wide_vec_t'(2)) * wide_vec_t'(step));
    vec.y = VEC_W'(wide_vec_t'(base.y) +
                   (wide_vec_t'(pick_row) - wide_vec_t'(2)) * wide_vec_t'(step));
    slice_last = !block16 || (quad_r == QUAD_W'(3));
    mask_left = mask;
    if (slice_last) begin
      mask_left[pick] = 1'b0;
    end
    round_last = slice_last && (mask_left == '0);
    block_last = round_last && (round == 2'd2);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= 1'b0;
      waiting_r <= 1'b0;
      round_r   <= '0;
      quad_r    <= '0;
      first_r   <= 1'b0;
    end else if (issue) begin
      active_r  <= !block_last;
      waiting_r <= round_last && !block_last;
      round_r   <= round;
      quad_r    <= slice_last ? '0 : quad_r + 1'b1;
      first_r   <= first && !slice_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else if (issue) begin
      mask_r <= mask_left;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      base_r <= base;
    end
  end

  assign o_idle = !active_r;

  // ===========================================================================
  // Candidate register
  // ===========================================================================

  logic                      cand_valid_r;
  logic        [ QUAD_W-1:0] cand_quad_r;
  logic        [SHIFT_W-1:0] cand_ox_r;
  logic        [SHIFT_W-1:0] cand_oy_r;
  logic        [        1:0] cand_fx_r;
  logic        [        1:0] cand_fy_r;
  logic                      cand_first_r;
  logic                      cand_last_r;
  vec_t                      cand_vec_r;
  logic                      cand_block_first_r;
  logic                      cand_round_last_r;
  logic                      cand_block_last_r;
  logic signed [        7:0] offset_x;
  logic signed [        7:0] offset_y;

  // integer part of the vector, relative to the window origin c - 3
  assign offset_x = 8'(vec.x >>> 2) - 8'(centre_x) + 8'(FINE_MARGIN_LO);
  assign offset_y = 8'(vec.y >>> 2) - 8'(centre_y) + 8'(FINE_MARGIN_LO);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_quad_r        <= '0;
      cand_first_r       <= 1'b0;
      cand_last_r        <= 1'b0;
      cand_block_first_r <= 1'b0;
      cand_round_last_r  <= 1'b0;
      cand_block_last_r  <= 1'b0;
    end else if (issue) begin
      cand_quad_r        <= block16 ? quad_r : '0;
      cand_first_r       <= !block16 || (quad_r == '0);
      cand_last_r        <= slice_last;
      cand_block_first_r <= first;
      cand_round_last_r  <= round_last;
      cand_block_last_r  <= block_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      cand_ox_r  <= SHIFT_W'(offset_x);
      cand_oy_r  <= SHIFT_W'(offset_y);
      cand_fx_r  <= vec.x[1:0];
      cand_fy_r  <= vec.y[1:0];
      cand_vec_r <= vec;
    end
  end

  // ===========================================================================
  // Slice selection
  // ===========================================================================

  // The reference slice is picked in four narrow steps (quadrant line,
  // offset line, quadrant column, offset column) rather than one wide mux.
  win_line_t [ SUB_SIDE-1:0]                quad_lines;
  win_line_t [TILE_SPAN-1:0]                slice_lines;
  pixel_t    [TILE_SPAN-1:0][ SUB_SIDE-1:0] quad_columns;
  pixel_t    [TILE_SPAN-1:0][TILE_SPAN-1:0] slice_ref;
  pixel_t    [     TILE-1:0][     TILE-1:0] slice_cur;

  always_comb begin
    for (int k = 0; k < SUB_SIDE; k++) begin
      quad_lines[k] = cand_quad_r[1] ? window_r[k+TILE] : window_r[k];
    end
    for (int j = 0; j < TILE_SPAN; j++) begin
      slice_lines[j] = quad_lines[j];
      for (int shift = 1; shift <= MAX_SHIFT; shift++) begin
        if (32'(cand_oy_r) == shift) begin
          slice_lines[j] = quad_lines[j+shift];
        end
      end
    end
    for (int j = 0; j < TILE_SPAN; j++) begin
      for (int k = 0; k < SUB_SIDE; k++) begin
        quad_columns[j][k] = cand_quad_r[0] ? slice_lines[j][k+TILE] : slice_lines[j][k];
      end
      for (int i = 0; i < TILE_SPAN; i++) begin
        slice_ref[j][i] = quad_columns[j][i];
        for (int shift = 1; shift <= MAX_SHIFT; shift++) begin
          if (32'(cand_ox_r) == shift) begin
            slice_ref[j][i] = quad_columns[j][i+shift];
          end
        end
      end
    end
    for (int j = 0; j < TILE; j++) begin
      for (int i = 0; i < TILE; i++) begin
        slice_cur[j][i] = current_r[j+(cand_quad_r[1]?TILE : 0)][i+(cand_quad_r[0]?TILE : 0)];
      end
    end
  end

  // ===========================================================================
  // Absolute-difference array
  // ===========================================================================

  logic                                                    arr_valid_r;
  logic                                                    arr_first_r;
  logic                                                    arr_last_r;
  cand_tag_t                                               arr_tag_r;
  logic        [          1:0]                             arr_fx_r;
  logic        [          1:0]                             arr_fy_r;
  pixel_t      [TILE_SPAN-1:0][TILE_SPAN-1:0]              ref_r;
  pixel_t      [     TILE-1:0][     TILE-1:0]              cur_r;
  logic signed [  LEVEL_W-1:0]                             arr_offset_r;
  logic        [SAD_UNITS-1:0][  PIXEL_W-1:0]              arr_cur;
  logic        [SAD_UNITS-1:0][          3:0][PIXEL_W-1:0] arr_ref;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arr_valid_r <= 1'b0;
    end else begin
      arr_valid_r <= cand_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arr_first_r <= 1'b0;
      arr_last_r  <= 1'b0;
      arr_tag_r   <= '0;
    end else if (cand_valid_r) begin
      arr_first_r <= cand_first_r;
      arr_last_r <= cand_last_r;
      arr_tag_r.vec <= cand_vec_r;
      arr_tag_r.length      <= LENGTH_W'(cand_vec_r.x < 0 ? -cand_vec_r.x : cand_vec_r.x) +
                               LENGTH_W'(cand_vec_r.y < 0 ? -cand_vec_r.y : cand_vec_r.y);
      arr_tag_r.block_first <= cand_block_first_r;
      arr_tag_r.round_last <= cand_round_last_r;
      arr_tag_r.block_last <= cand_block_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_valid_r) begin
      arr_fx_r <= cand_fx_r;
      arr_fy_r <= cand_fy_r;
      ref_r    <= slice_ref;
      cur_r    <= slice_cur;
      // The next block's buffers are copied while this block's last
      // candidate is still in the candidate register, so the offset is
      // taken here with the slice.
      arr_offset_r <= offset_r;
    end
  end

  // every array input is a flop output, spread over the four taps
  always_comb begin
    for (int j = 0; j < TILE; j++) begin
      for (int i = 0; i < TILE; i++) begin
        arr_cur[j*TILE+i]    = cur_r[j][i];
        arr_ref[j*TILE+i][0] = ref_r[j][i];
        arr_ref[j*TILE+i][1] = ref_r[j][i+1];
        arr_ref[j*TILE+i][2] = ref_r[j+1][i];
        arr_ref[j*TILE+i][3] = ref_r[j+1][i+1];
      end
    end
  end

  logic                  sad_valid;
  logic      [TAG_W-1:0] sad_tag_bits;
  cand_tag_t             sad_tag;
  logic      [SAD_W-1:0] sad;

  vtnr_sad_array #(
      .TAG_W(TAG_W)
  ) u_array (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(arr_valid_r),
      .i_first(arr_first_r),
      .i_last (arr_last_r),
      .i_tag  (arr_tag_r),
      .i_fx   (arr_fx_r),
      .i_fy   (arr_fy_r),
      .i_cur  (arr_cur),
      .i_ref  (arr_ref),
      .i_offset(arr_offset_r),
      .o_valid(sad_valid),
      .o_tag  (sad_tag_bits),
      .o_sad  (sad)
  );

  assign sad_tag = cand_tag_t'(sad_tag_bits);

  // ===========================================================================
  // Winner
  // ===========================================================================

  logic [LENGTH_W-1:0] best_length_r;
  logic [   SAD_W-1:0] best_sad_r;
  logic                result_valid_r;
  logic                better;

  // lower cost, then shorter vector, then raster order
  always_comb begin
    if (sad != best_sad_r) begin
      better = sad < best_sad_r;
    end else if (sad_tag.length != best_length_r) begin
      better = sad_tag.length < best_length_r;
    end else if (sad_tag.vec.y != best_vec_r.y) begin
      better = $signed(sad_tag.vec.y) < $signed(best_vec_r.y);
    end else begin
      better = $signed(sad_tag.vec.x) < $signed(best_vec_r.x);
    end
  end

  always_ff @(posedge i_clk) begin
    if (sad_valid && (sad_tag.block_first || better)) begin
      best_vec_r    <= sad_tag.vec;
      best_length_r <= sad_tag.length;
      best_sad_r    <= sad;
    end
  end

  // The next round's neighbours are found for every result, beside the
  // comparison, so that a new round can start in the cycle after its winner.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_half_x_r    <= '0;
      best_half_y_r    <= '0;
      best_quarter_x_r <= '0;
      best_quarter_y_r <= '0;
    end else if (sad_valid && (sad_tag.block_first || better)) begin
      best_half_x_r    <= near_ok(sad_tag.vec.x, 3'd2, cfg_r.range);
      best_half_y_r    <= near_ok(sad_tag.vec.y, 3'd2, cfg_r.range);
      best_quarter_x_r <= near_ok(sad_tag.vec.x, 3'd1, cfg_r.range);
      best_quarter_y_r <= near_ok(sad_tag.vec.y, 3'd1, cfg_r.range);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_done_r   <= 1'b0;
      result_valid_r <= 1'b0;
    end else begin
      round_done_r   <= sad_valid && sad_tag.round_last && !sad_tag.block_last;
      result_valid_r <= sad_valid && sad_tag.block_last;
    end
  end

  assign o_result_valid = result_valid_r;
  assign o_result_vec   = best_vec_r;
  assign o_result_sad   = best_sad_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam logic signed [7:0] SHIFT_LIMIT = 8'(MAX_SHIFT);

  logic signed [VEC_W:0] limit_now;
  logic signed [VEC_W:0] limit_r;
  logic        [    7:0] evaluated_r;
  logic                  vec_in_range;
  logic                  offset_in_window;

  assign limit_now = {2'b00, range, 2'b00};
  assign vec_in_range     = ((VEC_W + 1)'(vec.x) <= limit_now) &&
                            ((VEC_W + 1)'(vec.x) >= -limit_now) &&
                            ((VEC_W + 1)'(vec.y) <= limit_now) &&
                            ((VEC_W + 1)'(vec.y) >= -limit_now);
  assign offset_in_window = (offset_x >= 0) && (offset_x <= SHIFT_LIMIT) &&
                            (offset_y >= 0) && (offset_y <= SHIFT_LIMIT);

  // range of the block whose winner comes next
  always_ff @(posedge i_clk) begin
    if (issue && block_last) begin
      limit_r <= limit_now;
    end
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r);
  a_round_has_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> mask != '0);
  a_candidate_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> vec_in_range);
  a_offset_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> offset_in_window);
  a_wait_only_between_rounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_done_r |-> active_r && waiting_r);
  a_slices_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && i_start |-> quad_r == '0);

  // at least one candidate evaluated per block, and the winner in range
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evaluated_r <= '0;
    end else if (sad_valid) begin
      evaluated_r <= sad_tag.block_last ? '0 : evaluated_r + 1'b1;
    end
  end

  a_block_first_leads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sad_valid |-> sad_tag.block_first == (evaluated_r == '0));
  a_result_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_valid_r |-> ((VEC_W + 1)'(best_vec_r.x) <= limit_r) &&
                       ((VEC_W + 1)'(best_vec_r.x) >= -limit_r) &&
                       ((VEC_W + 1)'(best_vec_r.y) <= limit_r) &&
                       ((VEC_W + 1)'(best_vec_r.y) >= -limit_r));

  // block settings as the loader hands them over
  logic signed [       7:0] start_range;
  logic                     start_centre_ok;
  logic        [GRID_N-1:0] start_mask;

  assign start_range = 8'(i_search.range);
  assign start_mask = grid_mask(
      full_ok(i_search.cx, i_search.range), full_ok(i_search.cy, i_search.range)
  );
  assign start_centre_ok = (8'(i_search.cx) <= start_range) && (8'(i_search.cx) >= -start_range) &&
                           (8'(i_search.cy) <= start_range) && (8'(i_search.cy) >= -start_range);

  a_start_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (i_search.range >= RANGE_W'(MIN_RANGE)) && (i_search.range <= RANGE_W'(MAX_RANGE)));
  a_start_centre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> start_centre_ok);
  a_start_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_first_mask == start_mask);
`endif

endmodule
