// =============================================================================
// vtnr_fine_search_props.sv : candidates, window offsets and winner of the fine search
// =============================================================================

module vtnr_fine_search_props
  import vtnr_pkg::*;
  import vtnr_fine_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_start,
    input search_cfg_t              i_search,
    input logic        [GRID_N-1:0] i_first_mask,
    input window_t                  i_window,
    input cur_block_t               i_current,
    input logic signed [LEVEL_W-1:0] i_offset
);

  localparam int unsigned LIMIT_W = VEC_W + 1;

  typedef logic signed [LIMIT_W-1:0] limit_t;

  logic             o_idle;
  logic             o_result_valid;
  vec_t             o_result_vec;
  logic [SAD_W-1:0] o_result_sad;

  vtnr_fine_search u_search (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_search      (i_search),
      .i_first_mask  (i_first_mask),
      .i_window      (i_window),
      .i_current     (i_current),
      .i_offset      (i_offset),
      .o_idle        (o_idle),
      .o_result_valid(o_result_valid),
      .o_result_vec  (o_result_vec),
      .o_result_sad  (o_result_sad)
  );

  // ===========================================================================
  // Ranges of the blocks in hand
  // ===========================================================================

  // A candidate leaves the generator one cycle after its issue, so the
  // candidate register always holds a candidate of the newest block.
  logic [RANGE_W-1:0] range_r;
  limit_t             limit;
  logic               search_legal;
  logic               cand_in_range;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      range_r <= i_search.range;
    end
  end

  function automatic logic vec_within(input vec_t vec, input limit_t limit);
    return (limit_t'(vec.x) <= limit) && (limit_t'(vec.x) >= -limit) &&
        (limit_t'(vec.y) <= limit) && (limit_t'(vec.y) >= -limit);
  endfunction

  function automatic logic centre_within(input centre_t centre, input logic [RANGE_W-1:0] range);
    return (limit_t'(centre) <= limit_t'(range)) && (limit_t'(centre) >= -limit_t'(range));
  endfunction

  assign limit = limit_t'({range_r, 2'b00});

  // first-round candidates as the loader builds them, each within the range
  assign search_legal = !i_start || (
      o_idle && i_search.range >= RANGE_W'(MIN_RANGE) && i_search.range <= RANGE_W'(MAX_RANGE) &&
      centre_within(i_search.cx, i_search.range) && centre_within(i_search.cy, i_search.range) &&
      i_first_mask == grid_mask(full_ok(i_search.cx, i_search.range),
                                full_ok(i_search.cy, i_search.range)));

  assign cand_in_range   = !u_search.cand_valid_r || vec_within(u_search.cand_vec_r, limit);

  // range of each candidate in flight, carried beside it through the
  // candidate register, the array input and the five array stages
  localparam int unsigned FLIGHT = SAD_LATENCY + 2;

  logic [FLIGHT-1:0][RANGE_W-1:0] flight_range;
  logic [FLIGHT-1:1][RANGE_W-1:0] flight_range_r;

  always_ff @(posedge i_clk) begin
    flight_range_r[1] <= range_r;
    for (int p = 2; p < FLIGHT; p++) begin
      flight_range_r[p] <= flight_range_r[p-1];
    end
  end

  always_comb begin
    flight_range[0] = range_r;
    for (int p = 1; p < FLIGHT; p++) begin
      flight_range[p] = flight_range_r[p];
    end
  end

  // winner against the range of its own block
  logic [RANGE_W-1:0] result_range_r;
  logic               result_in_range;
  logic               offset_in_window;

  always_ff @(posedge i_clk) begin
    if (u_search.sad_valid) begin
      result_range_r <= flight_range[FLIGHT-1];
    end
  end

  assign result_in_range = !u_search.result_valid_r ||
      vec_within(u_search.best_vec_r, limit_t'({result_range_r, 2'b00}));

  // integer offset of every issued candidate within the loaded window
  assign offset_in_window = !u_search.issue || (
      u_search.offset_x >= 0 && u_search.offset_x <= 8'(MAX_SHIFT) &&
      u_search.offset_y >= 0 && u_search.offset_y <= 8'(MAX_SHIFT));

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
      assume (search_legal);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      f_cand_in_range : assert (cand_in_range);
      f_result_in_range : assert (result_in_range);
      f_offset_in_window : assert (offset_in_window);
    end
  end

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------

  // Candidates in flight, youngest first: candidate register, array input and
  // the five array stages. Every stage moves each cycle.
  logic      [FLIGHT-1:0] flight_valid;
  logic      [FLIGHT-1:0] flight_last;
  cand_tag_t [FLIGHT-1:0] flight_tag;
  logic      [FLIGHT-1:0] flight_first_last;
  logic      [FLIGHT-1:0] flight_round_open;
  logic      [FLIGHT-1:0] flight_ordered;
  logic [FLIGHT-1:0]              flight_in_range;
  logic [FLIGHT-1:0]              flight_current;
  logic [FLIGHT-1:0]              flight_behind;
  logic [FLIGHT-1:0]              flight_first_young;
  logic                           block_seen_r;
  logic                           best_stale_r;
  logic                           best_write;

  always_comb begin
    for (int p = 0; p < FLIGHT; p++) begin
      flight_in_range[p] = !flight_valid[p] ||
          vec_within(flight_tag[p].vec, limit_t'({flight_range[p], 2'b00}));
      flight_current[p]  = !flight_valid[p] || flight_range[p] == range_r;
    end
    // the last slice of the first candidate is its youngest
    for (int q = 0; q < FLIGHT; q++) begin
      flight_first_young[q] = 1'b1;
      for (int p = 0; p < q; p++) begin
        if (flight_first_last[q] && flight_valid[p] && flight_tag[p].block_first) begin
          flight_first_young[q] = 1'b0;
        end
      end
    end
    // candidates behind a first result belong to the newest block
    for (int p = 0; p < FLIGHT; p++) begin
      flight_behind[p] = 1'b0;
      for (int q = p; q < FLIGHT; q++) begin
        flight_behind[p] = flight_behind[p] || (flight_valid[q] && flight_tag[q].block_first);
      end
    end
  end

  always_comb begin
    flight_valid[0]          = u_search.cand_valid_r;
    flight_last[0]           = u_search.cand_last_r;
    flight_tag[0].vec        = u_search.cand_vec_r;
    flight_tag[0].length     = '0;
    flight_tag[0].block_first = u_search.cand_block_first_r;
    flight_tag[0].round_last = u_search.cand_round_last_r;
    flight_tag[0].block_last = u_search.cand_block_last_r;
    flight_valid[1]          = u_search.arr_valid_r;
    flight_last[1]           = u_search.arr_last_r;
    flight_tag[1]            = u_search.arr_tag_r;
    for (int stage = 0; stage < SAD_LATENCY; stage++) begin
      flight_valid[stage+2] = u_search.u_array.valid_r[stage];
      flight_last[stage+2]  = u_search.u_array.ctl_r[stage].last;
      flight_tag[stage+2]   = cand_tag_t'(u_search.u_array.ctl_r[stage].tag);
    end
    for (int p = 0; p < FLIGHT; p++) begin
      flight_first_last[p] = flight_valid[p] && flight_tag[p].block_first && flight_last[p];
      flight_round_open[p] = flight_valid[p] && flight_tag[p].round_last &&
          !flight_tag[p].block_last;
    end
    // while the winner is stale, a round end waits behind the block's first result
    for (int p = 0; p < FLIGHT; p++) begin
      flight_ordered[p] = !flight_round_open[p] || flight_tag[p].block_first;
      for (int q = p + 1; q < FLIGHT; q++) begin
        flight_ordered[p] = flight_ordered[p] || flight_first_last[q];
      end
    end
  end

  assign best_write = u_search.sad_valid && u_search.sad_tag.block_first;

  // the block's first result has set the winner and its neighbour masks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_seen_r <= 1'b0;
      best_stale_r <= 1'b0;
    end else if (i_start) begin
      block_seen_r <= 1'b1;
      best_stale_r <= 1'b1;
    end else if (best_write) begin
      best_stale_r <= 1'b0;
    end
  end

  function automatic logic [2:0] round_step(input logic [1:0] round);
    case (round)
      2'd0:    return 3'd4;
      2'd1:    return 3'd2;
      default: return 3'd1;
    endcase
  endfunction

  // grid positions whose vector stays within the range
  function automatic logic [GRID_N-1:0] range_mask(input vec_t base, input logic [1:0] round,
                                                   input logic [RANGE_W-1:0] range);
    logic      [GRID_N-1:0] mask;
    wide_vec_t              x;
    wide_vec_t              y;
    wide_vec_t              limit;
    limit = wide_vec_t'({range, 2'b00});
    for (int row = 0; row < GRID; row++) begin
      for (int column = 0; column < GRID; column++) begin
        x = wide_vec_t'(base.x) + (wide_vec_t'(column) - wide_vec_t'(2)) *
            wide_vec_t'(round_step(round));
        y = wide_vec_t'(base.y) + (wide_vec_t'(row) - wide_vec_t'(2)) *
            wide_vec_t'(round_step(round));
        mask[row*GRID+column] = (x <= limit) && (x >= -limit) && (y <= limit) && (y >= -limit);
      end
    end
    return mask;
  endfunction

  always_comb begin
    if (i_rst_n) begin
      if (block_seen_r) begin
        h_cfg_range :
        assert (u_search.cfg_r.range >= RANGE_W'(MIN_RANGE) &&
                u_search.cfg_r.range <= RANGE_W'(MAX_RANGE) && range_r == u_search.cfg_r.range);
        h_cfg_centre :
        assert (centre_within(u_search.cfg_r.cx, u_search.cfg_r.range) &&
                centre_within(u_search.cfg_r.cy, u_search.cfg_r.range));
      end
      h_idle : assert (block_seen_r || (!u_search.active_r && !u_search.cand_valid_r));
      if (u_search.active_r && !u_search.waiting_r) begin
        h_mask :
        assert ((u_search.mask_r & ~range_mask(u_search.base_r, u_search.round_r,
                                               u_search.cfg_r.range)) == '0);
      end
      h_round : assert (u_search.round_r != 2'd3 && (!u_search.waiting_r || u_search.round_r != 2'd2));
      if (block_seen_r && !best_stale_r) begin
        h_best_half :
        assert (u_search.best_half_x_r == near_ok(u_search.best_vec_r.x, 3'd2,
                                                  u_search.cfg_r.range) &&
                u_search.best_half_y_r == near_ok(u_search.best_vec_r.y, 3'd2,
                                                  u_search.cfg_r.range));
        h_best_quarter :
        assert (u_search.best_quarter_x_r == near_ok(u_search.best_vec_r.x, 3'd1,
                                                     u_search.cfg_r.range) &&
                u_search.best_quarter_y_r == near_ok(u_search.best_vec_r.y, 3'd1,
                                                     u_search.cfg_r.range));
      end
      if (best_stale_r) begin
        h_first_pending :
        assert ((u_search.active_r && u_search.first_r) || flight_first_last != '0);
        h_first_ahead : assert (&flight_ordered);
      end
      h_open_waits :
      assert (flight_round_open == '0 || (u_search.active_r && u_search.waiting_r));
      h_round_fresh : assert (u_search.round_r == '0 || !best_stale_r);
      h_done_fresh : assert (!u_search.round_done_r || !best_stale_r);
      h_done_waits : assert (!u_search.round_done_r || (u_search.active_r && u_search.waiting_r));
      h_flight_range : assert (&flight_in_range);
      if (block_seen_r && !best_stale_r) begin
        h_flight_current : assert (&flight_current);
        h_best_range : assert (vec_within(u_search.best_vec_r, limit));
      end
      if (best_stale_r) begin
        h_first_current : assert ((flight_behind & ~flight_current) == '0);
      end
      if (u_search.active_r && !u_search.waiting_r) begin
        h_mask_some : assert (u_search.mask_r != '0);
      end
      h_first_round :
      assert (flight_behind[0] == 1'b0 || (u_search.active_r && u_search.round_r == '0));
      h_first_slices :
      assert (!u_search.first_r || (u_search.active_r && !u_search.waiting_r &&
                                    u_search.round_r == '0 && u_search.cfg_r.block16));
      h_first_unfinished : assert (!u_search.first_r || flight_first_last == '0);
      h_first_young : assert (&flight_first_young);
      h_first_single : assert ((flight_first_last & (flight_first_last - 1'b1)) == '0);
      h_first_gone : assert (best_stale_r || flight_behind[0] == 1'b0);
      h_open_single : assert ((flight_round_open & (flight_round_open - 1'b1)) == '0);
      h_done_alone : assert (!u_search.round_done_r || flight_round_open == '0);
      h_quad_whole :
      assert ((u_search.active_r && !u_search.waiting_r) || u_search.quad_r == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Winner and offset helpers
  // ---------------------------------------------------------------------------

  // The winner register keeps the range of the block that last wrote it.
  // The second and third rounds start from the winner so far, which lies
  // within 8 and 10 quarter pixels of four times the centre, so their
  // candidates stay inside the window.
  localparam logic [GRID_N-1:0] INNER_MASK = grid_mask(5'b01110, 5'b01110);

  logic [RANGE_W-1:0] best_range_r;
  logic               best_written_r;
  logic               best_update;
  logic [FLIGHT-1:0]  flight_round_near;
  logic [FLIGHT-1:0]  flight_stale_range;
  logic [FLIGHT-1:0]  flight_first;
  logic [FLIGHT-1:0]  flight_block_last;
  logic [FLIGHT-1:0]  flight_after_last;
  logic [FLIGHT-1:0]  flight_ends_apart;
  logic [FLIGHT-1:0]  flight_last_closes;
  logic [FLIGHT-1:0]  flight_slice_next;

  assign best_update = u_search.sad_valid && (u_search.sad_tag.block_first || u_search.better);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_written_r <= 1'b0;
    end else if (best_update) begin
      best_written_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (best_update) begin
      best_range_r <= flight_range[FLIGHT-1];
    end
  end

  function automatic int round_bound(input logic [1:0] round);
    case (round)
      2'd0:    return 8;
      2'd1:    return 10;
      default: return 11;
    endcase
  endfunction

  function automatic logic near_centre(input vec_t vec, input int bound);
    wide_vec_t x;
    wide_vec_t y;
    x = wide_vec_t'(vec.x) - (wide_vec_t'(u_search.cfg_r.cx) <<< 2);
    y = wide_vec_t'(vec.y) - (wide_vec_t'(u_search.cfg_r.cy) <<< 2);
    return (x <= wide_vec_t'(bound)) && (x >= -wide_vec_t'(bound)) &&
        (y <= wide_vec_t'(bound)) && (y >= -wide_vec_t'(bound));
  endfunction

  always_comb begin
    for (int p = 0; p < FLIGHT; p++) begin
      flight_first[p]      = flight_tag[p].block_first;
      flight_block_last[p] = flight_tag[p].block_last;
      flight_round_near[p] = !flight_valid[p] || (best_stale_r && !flight_behind[p]) ||
          near_centre(flight_tag[p].vec, round_bound(u_search.round_r));

      // a candidate younger than a block's last one belongs to a later block
      flight_after_last[p] = 1'b1;
      for (int q = p + 1; q < FLIGHT; q++) begin
        if (flight_valid[p] && !flight_behind[p] && flight_valid[q] && flight_block_last[q]) begin
          flight_after_last[p] = 1'b0;
        end
      end

      // the first and last results of one block are never in flight together
      flight_ends_apart[p] = 1'b1;
      for (int q = p + 1; q < FLIGHT; q++) begin
        if (flight_valid[p] && flight_block_last[p] && flight_valid[q] && flight_first[q]) begin
          flight_ends_apart[p] = 1'b0;
        end
      end

      // the search stays idle behind a block's last candidate until the next
      // block's first candidate is issued
      flight_last_closes[p] = !flight_valid[p] || !flight_block_last[p] || !u_search.active_r;
      for (int q = 0; q < p; q++) begin
        if (flight_valid[q] && flight_first[q]) begin
          flight_last_closes[p] = 1'b1;
        end
      end

      flight_stale_range[p] = !flight_valid[p] || flight_behind[p] ||
          (best_written_r && flight_range[p] == best_range_r);
    end

    // the slices of one candidate follow each other without a gap
    flight_slice_next[0] = 1'b1;
    for (int p = 1; p < FLIGHT; p++) begin
      flight_slice_next[p] = !flight_valid[p] || flight_last[p] ||
          (flight_valid[p-1] && flight_first[p-1] == flight_first[p]);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_unseen_empty : assert (block_seen_r || flight_valid == '0);
      h_first_not_last : assert ((flight_valid & flight_first & flight_block_last) == '0);
      h_last_then_first : assert (&flight_after_last);
      h_ends_apart : assert (&flight_ends_apart);
      h_last_closes : assert (&flight_last_closes);
      h_slice_next : assert (&flight_slice_next);
      if (flight_valid[0] && !flight_last[0]) begin
        h_slice_issue :
        assert (u_search.active_r && !u_search.waiting_r && u_search.first_r == flight_first[0]);
      end
      h_best_own :
      assert (!best_written_r || vec_within(u_search.best_vec_r, limit_t'({best_range_r, 2'b00})));
      h_result_range :
      assert (!u_search.result_valid_r || (best_written_r && result_range_r == best_range_r));
      if (block_seen_r && !best_stale_r) begin
        h_best_current : assert (best_written_r && best_range_r == range_r);
        h_best_round : assert (near_centre(u_search.best_vec_r, round_bound(u_search.round_r)));
      end
      if (best_stale_r) begin
        h_stale_range : assert (&flight_stale_range);
      end
      if (block_seen_r) begin
        h_flight_round : assert (&flight_round_near);
      end
      if (u_search.active_r && !u_search.waiting_r) begin
        if (u_search.round_r == 2'd0) begin
          h_base_centre :
          assert (u_search.base_r.x == VEC_W'(u_search.cfg_r.cx) <<< 2 &&
                  u_search.base_r.y == VEC_W'(u_search.cfg_r.cy) <<< 2);
        end else begin
          h_base_round : assert (near_centre(u_search.base_r, round_bound(u_search.round_r - 1'b1)));
          h_mask_inner : assert ((u_search.mask_r & ~INNER_MASK) == '0);
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      c_edge_min :
      cover (u_search.cand_valid_r && range_r == RANGE_W'(MIN_RANGE) &&
             u_search.cand_vec_r.x == -VEC_W'(4 * MIN_RANGE));
      c_edge_max :
      cover (u_search.cand_valid_r && range_r == RANGE_W'(MAX_RANGE) &&
             u_search.cand_vec_r.y == VEC_W'(4 * MAX_RANGE));
    end
  end
`else

  // ===========================================================================
  // Simulation form
  // ===========================================================================

  int unsigned failures = 0;
  int unsigned results = 0;
  int unsigned edge_candidates = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && o_result_valid) begin
      results <= results + 1;
    end
    if (i_rst_n && u_search.cand_valid_r && (limit_t'(u_search.cand_vec_r.x) == limit ||
                                             limit_t'(u_search.cand_vec_r.y) == -limit)) begin
      edge_candidates <= edge_candidates + 1;
    end
  end

  m_search_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) search_legal)
  else fail("testbench started a block outside the search contract");

  a_cand_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_in_range)
  else fail($sformatf("candidate (%0d, %0d) outside range %0d", u_search.cand_vec_r.x,
                      u_search.cand_vec_r.y, range_r));

  a_result_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_in_range)
  else fail($sformatf("winner (%0d, %0d) outside range %0d", u_search.best_vec_r.x,
                      u_search.best_vec_r.y, result_range_r));

  a_offset_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offset_in_window)
  else fail($sformatf("candidate offset (%0d, %0d) outside the window", u_search.offset_x,
                      u_search.offset_y));

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("ERROR fine search time %0t: %s", $time, what);
    end
  endfunction
`endif

endmodule
