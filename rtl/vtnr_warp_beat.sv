// =============================================================================
// vtnr_warp_beat.sv : warp beat pipeline and output queue
// =============================================================================

module vtnr_warp_beat
  import vtnr_pkg::*;
#(
    localparam int unsigned WIN_W = SEG_PIXELS * PIXEL_W + SEG_PIXELS + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // beat read from the stores this cycle
    input  logic                 i_emit,
    output logic                 o_room,
    input  logic [    CTX_W-1:0] i_ctx,
    input  logic [ ROWSEQ_W-1:0] i_rowseq,
    input  logic [LB_LINE_W-1:0] i_lb_line,
    input  logic [     BX_W-1:0] i_bx,
    input  logic [     BY_W-1:0] i_by,
    input  logic                 i_row_last,
    input  logic                 i_frame_last,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the quarter-pixel fractions select the filter weights
    input  vec_t [ NUM_REFS-1:0] i_vec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 i_block16,
    input  logic [ NUM_REFS-1:0] i_use,
    input  logic [          3:0] i_line,
    input  logic [          2:0] i_pair,

    // store read data, one cycle after the read
    input logic [NUM_REFS-1:0][WIN_W-1:0] i_even_rdata,
    input logic [NUM_REFS-1:0][WIN_W-1:0] i_odd_rdata,
    input logic [  WORD_W-1:0]            i_cur_rdata,

    // candidates, two pixels a beat
    output logic      o_beat_valid,
    input  logic      i_beat_ready,
    output pix_beat_t o_beat
);

  localparam int unsigned STAGES = 4;  // interpolator depth
  localparam int unsigned OUT_DEPTH = 8;  // beats read and not yet taken
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic [SEG_PIXELS-1:0][PIXEL_W-1:0] pixels;
    logic [SEG_PIXELS-1:0]              outside;
    logic                               line_outside;
  } win_line_t;

  // ===========================================================================
  // Queue credit
  // ===========================================================================

  // Room is given for the read of the next cycle, so every beat read finds a
  // free queue entry and the pipeline has no stall.
  logic [OUT_COUNT_W-1:0] out_used_r;
  logic [OUT_COUNT_W-1:0] out_used_nxt;
  logic                   out_pop;

  assign out_pop      = o_beat_valid && i_beat_ready;
  assign out_used_nxt = out_used_r + OUT_COUNT_W'(i_emit) - OUT_COUNT_W'(out_pop);
  assign o_room       = out_used_nxt < OUT_COUNT_W'(OUT_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_used_r <= '0;
    end else begin
      out_used_r <= out_used_nxt;
    end
  end

  // ===========================================================================
  // Stage 1: beat position and block fields, RAM read in flight
  // ===========================================================================

  logic                      p1_valid_r;
  logic [    CTX_W-1:0]      p1_ctx_r;
  logic [ ROWSEQ_W-1:0]      p1_rowseq_r;
  logic [LB_LINE_W-1:0]      p1_lb_line_r;
  logic [     BX_W-1:0]      p1_bx_r;
  logic [     BY_W-1:0]      p1_by_r;
  logic                      p1_row_last_r;
  logic                      p1_frame_last_r;
  logic [ NUM_REFS-1:0][1:0] p1_fx_r;
  logic [ NUM_REFS-1:0][1:0] p1_fy_r;
  logic                      p1_block16_r;
  logic [ NUM_REFS-1:0]      p1_use_r;
  logic [          3:0]      p1_line_r;
  logic [          2:0]      p1_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= i_emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_emit) begin
      p1_ctx_r        <= i_ctx;
      p1_rowseq_r     <= i_rowseq;
      p1_lb_line_r    <= i_lb_line;
      p1_bx_r         <= i_bx;
      p1_by_r         <= i_by;
      p1_row_last_r   <= i_row_last;
      p1_frame_last_r <= i_frame_last;
      for (int k = 0; k < NUM_REFS; k++) begin
        p1_fx_r[k] <= i_vec[k].x[1:0];
        p1_fy_r[k] <= i_vec[k].y[1:0];
      end
      p1_block16_r <= i_block16;
      p1_use_r     <= i_use;
      p1_line_r    <= i_line;
      p1_pair_r    <= i_pair;
    end
  end

  // ===========================================================================
  // Stage 2: samples of every reference for both lanes
  // ===========================================================================

  logic      [NUM_REFS-1:0][   LANES-1:0][3:0][PIXEL_W-1:0] sample;
  logic      [   LANES-1:0][NUM_REFS-1:0]                   sample_ok;
  pix_beat_t                                                beat_nxt;
  logic      [ LB_LINE_W:0]                                 ring_sum;

  always_comb begin
    for (int k = 0; k < NUM_REFS; k++) begin
      win_line_t upper;
      win_line_t lower;
      logic [1:0] fx;
      logic [1:0] fy;
      upper = p1_line_r[0] ? i_odd_rdata[k] : i_even_rdata[k];
      lower = p1_line_r[0] ? i_even_rdata[k] : i_odd_rdata[k];
      fx    = p1_fx_r[k];
      fy    = p1_fy_r[k];
      for (int l = 0; l < LANES; l++) begin
        logic [4:0] col;
        logic       bad;
        col = {1'b0, p1_pair_r, 1'(l)};
        sample[k][l][0] = upper.pixels[col];
        sample[k][l][1] = upper.pixels[col+5'd1];
        sample[k][l][2] = lower.pixels[col];
        sample[k][l][3] = lower.pixels[col+5'd1];
        bad = upper.line_outside || upper.outside[col] ||
              ((fx != 2'd0) && (upper.line_outside || upper.outside[col + 5'd1])) ||
              ((fy != 2'd0) && (lower.line_outside || lower.outside[col])) ||
              ((fx != 2'd0) && (fy != 2'd0) &&
               (lower.line_outside || lower.outside[col + 5'd1]));
        sample_ok[l][k] = p1_use_r[k] && !bad;
      end
    end
  end

  assign ring_sum = (LB_LINE_W + 1)'(p1_lb_line_r) + (LB_LINE_W + 1)'(p1_line_r);

  always_comb begin
    beat_nxt = '0;
    beat_nxt.ctx = p1_ctx_r;
    beat_nxt.rowseq = p1_rowseq_r;
    beat_nxt.line       = (ring_sum >= (LB_LINE_W + 1)'(LB_LINES))
                          ? LB_LINE_W'(ring_sum - (LB_LINE_W + 1)'(LB_LINES))
                          : LB_LINE_W'(ring_sum);
    beat_nxt.row_line = p1_lb_line_r;
    beat_nxt.bx = p1_bx_r;
    beat_nxt.by = p1_by_r;
    beat_nxt.pair = p1_pair_r;
    beat_nxt.line_last = p1_pair_r == (p1_block16_r ? 3'd7 : 3'd3);
    beat_nxt.block_last = beat_nxt.line_last && (p1_line_r == (p1_block16_r ? 4'd15 : 4'd7));
    beat_nxt.row_last = p1_row_last_r;
    beat_nxt.frame_last = p1_frame_last_r;
    for (int l = 0; l < LANES; l++) begin
      beat_nxt.cur[l] = i_cur_rdata[{p1_pair_r, 1'(l)}*PIXEL_W+:PIXEL_W];
    end
    beat_nxt.cand_valid = sample_ok;
  end

  logic                                                  p2_valid_r;
  pix_beat_t                                             p2_beat_r;
  logic      [NUM_REFS-1:0][LANES-1:0][3:0][PIXEL_W-1:0] p2_sample_r;
  logic      [NUM_REFS-1:0][      1:0]                   p2_fx_r;
  logic      [NUM_REFS-1:0][      1:0]                   p2_fy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
      p2_beat_r   <= beat_nxt;
      p2_sample_r <= sample;
      p2_fx_r     <= p1_fx_r;
      p2_fy_r     <= p1_fy_r;
    end
  end

  // ===========================================================================
  // Stages 3 to 6: interpolation, block fields alongside
  // ===========================================================================

  logic [NUM_REFS-1:0][LANES-1:0][PIXEL_W-1:0] cand;

  for (genvar k = 0; k < NUM_REFS; k++) begin : g_ref
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      vtnr_warp_interp u_interp (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_a    (p2_sample_r[k][l][0]),
          .i_b    (p2_sample_r[k][l][1]),
          .i_c    (p2_sample_r[k][l][2]),
          .i_d    (p2_sample_r[k][l][3]),
          .i_fx   (p2_fx_r[k]),
          .i_fy   (p2_fy_r[k]),
          .o_cand (cand[k][l])
      );
    end
  end

  logic      [STAGES-1:0] tail_valid_r;
  pix_beat_t [STAGES-1:0] tail_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_valid_r <= '0;
    end else begin
      tail_valid_r <= {tail_valid_r[STAGES-2:0], p2_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (p2_valid_r) begin
      tail_beat_r[0] <= p2_beat_r;
    end
    for (int i = 1; i < STAGES; i++) begin
      if (tail_valid_r[i-1]) begin
        tail_beat_r[i] <= tail_beat_r[i-1];
      end
    end
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================

  pix_beat_t                   out_beat;
  logic                        out_room;
  logic      [OUT_COUNT_W-1:0] out_count;

  always_comb begin
    out_beat = tail_beat_r[STAGES-1];
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < NUM_REFS; k++) begin
        out_beat.cand[l][k] = cand[k][l];
      end
    end
  end

  vtnr_fifo #(
      .WIDTH($bits(pix_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(tail_valid_r[STAGES-1]),
      .o_ready(out_room),
      .i_data (out_beat),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (o_beat),
      .o_count(out_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ));
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_valid_r[STAGES-1] |-> out_room);

  // every beat read is in the pipeline or the output queue
  int unsigned out_held;

  always_comb begin
    out_held = 32'(p1_valid_r) + 32'(p2_valid_r) + 32'(out_count);
    for (int i = 0; i < STAGES; i++) begin
      out_held += 32'(tail_valid_r[i]);
    end
  end

  a_out_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(out_used_r) == out_held);
`endif

endmodule
