// =============================================================================
// vtnr_composer_refine_props.sv : candidate and winner range of the composer refinement
// =============================================================================

module vtnr_composer_refine_props
  import vtnr_pkg::*;
(
    input logic                                                 i_clk,
    input logic                                                 i_rst_n,
    input logic      [         1:0]                             i_slot_ready,
    input desc_t                                                i_slot_desc,
    input logic                                                 i_slot_bypass,
    input logic      [         2:0]                             i_slot_refs,
    input vec_t      [NUM_REFS-2:0]                             i_slot_pred,
    input logic      [NUM_REFS-2:0]                             i_slot_poison,
    input vec_comp_t [NUM_REFS-2:0]                             i_slot_low_x,
    input vec_comp_t [NUM_REFS-2:0]                             i_slot_low_y,
    input logic                                                 i_slot_block16,
    input logic      [ RANGE_W-1:0]                             i_slot_range,
    input logic      [NUM_REFS-2:0][LEVEL_W-1:0]                i_slot_offset,
    input logic                                                 i_cur_wr,
    input logic                                                 i_cur_slot,
    input logic      [         3:0]                             i_cur_line,
    input logic      [STRIP_PIXELS-1:0][PIXEL_W-1:0]            i_cur_data,
    input logic      [NUM_REFS-2:0]                             i_window_wr,
    input logic                                                 i_window_slot,
    input logic      [NUM_REFS-2:0][4:0]                        i_window_line,
    input logic      [NUM_REFS-2:0]                             i_window_part,
    input logic      [NUM_REFS-2:0][SEG_PIXELS-1:0][PIXEL_W-1:0] i_window_data,
    input logic                                                 i_desc_ready
);

  localparam int unsigned REFINED = NUM_REFS - 1;
  localparam int unsigned LIMIT_W = VEC_W + 3;

  typedef logic signed [LIMIT_W-1:0] limit_t;

  logic  o_slot_free;
  logic  o_slot_sel;
  logic  o_desc_valid;
  desc_t o_desc;

  vtnr_composer_refine u_refine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_slot_ready  (i_slot_ready),
      .o_slot_free   (o_slot_free),
      .o_slot_sel    (o_slot_sel),
      .i_slot_desc   (i_slot_desc),
      .i_slot_bypass (i_slot_bypass),
      .i_slot_refs   (i_slot_refs),
      .i_slot_pred   (i_slot_pred),
      .i_slot_poison (i_slot_poison),
      .i_slot_low_x  (i_slot_low_x),
      .i_slot_low_y  (i_slot_low_y),
      .i_slot_block16(i_slot_block16),
      .i_slot_range  (i_slot_range),
      .i_slot_offset (i_slot_offset),
      .i_cur_wr      (i_cur_wr),
      .i_cur_slot    (i_cur_slot),
      .i_cur_line    (i_cur_line),
      .i_cur_data    (i_cur_data),
      .i_window_wr   (i_window_wr),
      .i_window_slot (i_window_slot),
      .i_window_line (i_window_line),
      .i_window_part (i_window_part),
      .i_window_data (i_window_data),
      .o_desc_valid  (o_desc_valid),
      .i_desc_ready  (i_desc_ready),
      .o_desc        (o_desc)
  );

  // ===========================================================================
  // Slot held by the refinement
  // ===========================================================================

  // A ready slot keeps its settings until the refinement frees it.
  logic                            hold_r;
  logic                            sel_r;
  logic        [RANGE_W-1:0]       range_r;
  vec_t        [REFINED-1:0]       pred_r;
  logic        [REFINED-1:0][LEVEL_W-1:0] offset_r;
  logic        [        2:0]       refs_r;
  logic                            bypass_r;
  logic                            block16_r;
  limit_t                          limit;
  logic                            slot_legal;
  logic                            slot_kept;
  logic                            cost_in_range;
  logic                            issue_in_range;

  function automatic logic vec_within(input limit_t x, input limit_t y, input limit_t limit);
    return (x <= limit) && (x >= -limit) && (y <= limit) && (y >= -limit);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= i_slot_ready[o_slot_sel] && !o_slot_free;
    end
  end

  always_ff @(posedge i_clk) begin
    sel_r     <= o_slot_sel;
    range_r   <= i_slot_range;
    pred_r    <= i_slot_pred;
    offset_r  <= i_slot_offset;
    refs_r    <= i_slot_refs;
    bypass_r  <= i_slot_bypass;
    block16_r <= i_slot_block16;
  end

  assign limit = limit_t'({i_slot_range, 2'b00});

  // a refined slot has one to three references, each predictor clamped by
  // the front
  always_comb begin
    slot_legal = !i_slot_ready[o_slot_sel] || i_slot_bypass || (
        i_slot_range >= RANGE_W'(MIN_RANGE) && i_slot_range <= RANGE_W'(MAX_RANGE) &&
        i_slot_refs >= 3'd1 && i_slot_refs <= 3'(REFINED));
    for (int index = 0; index < REFINED; index++) begin
      if (i_slot_ready[o_slot_sel] && !i_slot_bypass && 3'(index) < i_slot_refs &&
          !vec_within(limit_t'(i_slot_pred[index].x), limit_t'(i_slot_pred[index].y), limit)) begin
        slot_legal = 1'b0;
      end
    end
  end

  always_comb begin
    slot_kept = !hold_r || (i_slot_ready[o_slot_sel] && o_slot_sel == sel_r &&
        i_slot_range == range_r && i_slot_refs == refs_r && i_slot_bypass == bypass_r &&
        i_slot_block16 == block16_r && i_slot_offset == offset_r);
    for (int index = 0; index < REFINED; index++) begin
      if (hold_r && 3'(index) < refs_r && i_slot_pred[index] != pred_r[index]) begin
        slot_kept = 1'b0;
      end
    end
  end

  // a candidate leaves the mask stage with its reference, row and column
  function automatic logic tag_in_range(input logic [5:0] tag);
    vec_t pred;
    pred = i_slot_pred[0];
    for (int index = 1; index < REFINED; index++) begin
      if (tag[5:4] == 2'(index)) begin
        pred = i_slot_pred[index];
      end
    end
    return vec_within(limit_t'(pred.x) + limit_t'(tag[1:0]) - limit_t'(1),
                      limit_t'(pred.y) + limit_t'(tag[3:2]) - limit_t'(1), limit);
  endfunction

  assign cost_in_range  = !u_refine.cost_valid_r ||
      vec_within(limit_t'(u_refine.cost_vec_r.x), limit_t'(u_refine.cost_vec_r.y), limit);
  assign issue_in_range = !u_refine.p1_valid_r || tag_in_range(u_refine.p1_tag_r);

  // every reference of a refined block is written with a winner in range
  logic written_whole;
  logic written_in_range;

  always_comb begin
    written_whole    = 1'b1;
    written_in_range = 1'b1;
    for (int index = 0; index < REFINED; index++) begin
      if (u_refine.finish && !i_slot_bypass && 3'(index) < i_slot_refs) begin
        if (!u_refine.best_valid_r[index]) begin
          written_whole = 1'b0;
        end
        if (!vec_within(limit_t'(u_refine.best_vec_r[index].x),
                        limit_t'(u_refine.best_vec_r[index].y), limit)) begin
          written_in_range = 1'b0;
        end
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
    if (i_rst_n) begin
      assume (slot_legal);
      assume (slot_kept);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      f_issue_in_range : assert (issue_in_range);
      f_cost_in_range : assert (cost_in_range);
      f_winner_whole : assert (written_whole);
      f_best_in_range : assert (written_in_range);
    end
  end

  // induction helpers: candidates in flight came from the slot in hand
  always_comb begin
    if (i_rst_n) begin
      h_busy_held :
      assert (3'(u_refine.state_r) == 3'd0 || 3'(u_refine.state_r) == 3'd3 || hold_r);
      if (u_refine.p2_valid_r) begin
        h_p2 : assert (tag_in_range(u_refine.p2_tag_r) && hold_r);
        h_p2_ref : assert (3'(u_refine.p2_tag_r[5:4]) < i_slot_refs);
      end
      if (u_refine.p1_valid_r) begin
        h_p1 : assert (hold_r);
        h_p1_ref : assert (3'(u_refine.p1_tag_r[5:4]) < i_slot_refs);
      end
      if (u_refine.cost_valid_r) begin
        h_cost : assert (hold_r);
      end
    end
  end

  // Slices of one candidate issue on consecutive cycles, so a slice that is
  // not the last has the next one right behind it.
  localparam int unsigned FLIGHT = SAD_LATENCY + 2;

  logic [FLIGHT-1:0] flight_valid;
  logic [FLIGHT-1:0] flight_last;
  logic [       5:0] flight_lasts;

  always_comb begin
    flight_valid[0] = u_refine.p1_valid_r;
    flight_last[0]  = u_refine.p1_last_r;
    flight_valid[1] = u_refine.p2_valid_r;
    flight_last[1]  = u_refine.p2_last_r;
    for (int stage = 0; stage < SAD_LATENCY; stage++) begin
      flight_valid[stage+2] = u_refine.u_sad_array.valid_r[stage];
      flight_last[stage+2]  = u_refine.u_sad_array.ctl_r[stage].last;
    end
    flight_lasts = '0;
    for (int p = 0; p < FLIGHT; p++) begin
      flight_lasts = flight_lasts + 6'(flight_valid[p] && flight_last[p]);
    end
  end

  for (genvar p = 1; p < FLIGHT; p++) begin : g_slices
    always_comb begin
      if (i_rst_n && flight_valid[p] && !flight_last[p]) begin
        h_next_slice : assert (flight_valid[p-1]);
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      if (flight_valid[0] && !flight_last[0]) begin
        h_mid_candidate : assert (3'(u_refine.state_r) == 3'd1 && u_refine.cand_ok);
      end
      if (3'(u_refine.state_r) != 3'd0) begin
        h_in_flight : assert (u_refine.issued_r - u_refine.returned_r == flight_lasts);
      end
      if (3'(u_refine.state_r) == 3'd0 || 3'(u_refine.state_r) == 3'd3) begin
        h_drained : assert (flight_valid == '0 && !u_refine.cost_valid_r);
      end
    end
  end

  for (genvar stage = 0; stage < SAD_LATENCY; stage++) begin : g_array
    always_comb begin
      if (i_rst_n && u_refine.u_sad_array.valid_r[stage]) begin
        h_array : assert (tag_in_range(u_refine.u_sad_array.ctl_r[stage].tag) && hold_r);
        h_array_ref : assert (3'(u_refine.u_sad_array.ctl_r[stage].tag[5:4]) < i_slot_refs);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Winner helpers
  // ---------------------------------------------------------------------------

  // The centre candidate of each reference is the predictor itself, which is
  // within the range, so it is always issued and its cost always returns.
  logic [REFINED-1:0] centre_done_r;
  logic [REFINED-1:0] centre_owed;
  logic               busy;

  assign busy = 3'(u_refine.state_r) != 3'd0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !busy) begin
      centre_done_r <= '0;
    end else if (u_refine.issue && u_refine.last_slice && u_refine.col_r == 2'd1 &&
                 u_refine.row_r == 2'd1) begin
      centre_done_r[u_refine.ref_r] <= 1'b1;
    end
  end

  // a reference whose centre is issued has no winner yet only while one of
  // its last slices or its cost is in flight
  always_comb begin
    for (int index = 0; index < REFINED; index++) begin
      centre_owed[index] =
          (u_refine.p1_valid_r && u_refine.p1_last_r && u_refine.p1_tag_r[5:4] == 2'(index)) ||
          (u_refine.p2_valid_r && u_refine.p2_last_r && u_refine.p2_tag_r[5:4] == 2'(index)) ||
          (u_refine.cost_valid_r && u_refine.cost_ref_r == 2'(index));
      for (int stage = 0; stage < SAD_LATENCY; stage++) begin
        if (u_refine.u_sad_array.valid_r[stage] && u_refine.u_sad_array.ctl_r[stage].last &&
            u_refine.u_sad_array.ctl_r[stage].tag[5:4] == 2'(index)) begin
          centre_owed[index] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      if (3'(u_refine.state_r) == 3'd1 || 3'(u_refine.state_r) == 3'd2) begin
        h_not_bypass : assert (!i_slot_bypass);
      end
      if (3'(u_refine.state_r) == 3'd3) begin
        h_final_held : assert (hold_r);
      end
      if (3'(u_refine.state_r) == 3'd1) begin
        h_ref_range : assert (3'(u_refine.ref_r) < i_slot_refs);
      end
    end
  end

  for (genvar index = 0; index < REFINED; index++) begin : g_refs
    always_comb begin
      if (i_rst_n) begin
        if (3'(u_refine.state_r) == 3'd1 && (2'(index) < u_refine.ref_r ||
            (2'(index) == u_refine.ref_r && (u_refine.row_r == 2'd2 ||
             (u_refine.row_r == 2'd1 && u_refine.col_r == 2'd2))))) begin
          h_centre_passed : assert (centre_done_r[index]);
        end
        if (3'(u_refine.state_r) == 3'd2 && 3'(index) < i_slot_refs) begin
          h_centre_drained : assert (centre_done_r[index]);
        end
        if (3'(u_refine.state_r) == 3'd3 && !i_slot_bypass && 3'(index) < i_slot_refs) begin
          h_final_winner : assert (u_refine.best_valid_r[index]);
        end
        if (busy && centre_done_r[index]) begin
          h_centre_owed : assert (u_refine.best_valid_r[index] || centre_owed[index]);
        end
        if (busy && u_refine.best_valid_r[index]) begin
          h_best_range :
          assert (vec_within(limit_t'(u_refine.best_vec_r[index].x),
                             limit_t'(u_refine.best_vec_r[index].y), limit));
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      c_edge :
      cover (u_refine.cost_valid_r && i_slot_range == RANGE_W'(MIN_RANGE) &&
             u_refine.cost_vec_r.x == -VEC_W'(4 * MIN_RANGE));
      c_skipped : cover (3'(u_refine.state_r) == 3'd1 && !u_refine.cand_ok);
    end
  end
`else

  // ===========================================================================
  // Simulation form
  // ===========================================================================

  int unsigned failures = 0;
  int unsigned costs = 0;
  int unsigned skipped = 0;
  int unsigned written = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && u_refine.cost_valid_r) begin
      costs <= costs + 1;
    end
    if (i_rst_n && 3'(u_refine.state_r) == 3'd1 && !u_refine.cand_ok) begin
      skipped <= skipped + 1;
    end
    if (i_rst_n && u_refine.finish && !i_slot_bypass) begin
      written <= written + 1;
    end
  end

  m_slot_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_legal)
  else fail("testbench offered a slot outside the contract");

  m_slot_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_kept)
  else fail("testbench changed a slot before it was freed");

  a_issue_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_in_range)
  else fail("candidate issued outside the range");

  a_cost_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cost_in_range)
  else fail($sformatf("cost vector (%0d, %0d) outside the range", u_refine.cost_vec_r.x,
                      u_refine.cost_vec_r.y));

  a_winner_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) written_whole)
  else fail("refined block written without a winner for every reference");

  a_best_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) written_in_range)
  else fail("refined block written with a winner outside the range");

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("ERROR composer refine time %0t: %s", $time, what);
    end
  endfunction
`endif

endmodule
