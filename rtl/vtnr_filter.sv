// =============================================================================
// vtnr_filter.sv : median, persistence blend and in-place write-back
// =============================================================================

module vtnr_filter
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the height, block size, block rows, weight and K of a context are used.
    input  ctx_t      [NUM_CTX-1:0] i_ctx_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_beat_valid,
    output logic                    o_beat_ready,
    input  pix_beat_t               i_beat,

    input wo_progress_t i_wo_progress,

    // line buffer write-back
    output logic    o_lb_req_valid,
    input  logic    i_lb_req_ready,
    output lb_req_t o_lb_req,

    // write-back progress for the emitter
    output logic                     o_row_start,
    output row_t                     o_row,
    output wb_progress_t             o_wb_progress,
    output logic                     o_frame_filtered,
    output logic         [CTX_W-1:0] o_frame_filtered_ctx
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned MEDIAN_LATENCY = 8;
  localparam int unsigned BLEND_LATENCY = 3;
  localparam int unsigned SIDE_STAGES = MEDIAN_LATENCY + BLEND_LATENCY;
  localparam int unsigned WB_FIFO_DEPTH = 4;
  localparam int unsigned WB_FIFO_COUNT_W = $clog2(WB_FIFO_DEPTH + 1);

  localparam int unsigned HALF_W = WORD_W / 2;
  localparam int unsigned BEAT_W = LANES * PIXEL_W;
  localparam int unsigned BLOCK_LINE_W = $clog2(MAX_BLOCK);
  localparam int unsigned PAIR_LINES = 8;  // lines of an 8x8 block

  typedef logic [PIXEL_W-1:0] pixel_t;

  // position and flags of one beat, carried beside the pixel lanes
  typedef struct packed {
    logic [CTX_W-1:0]        ctx;
    logic [ROWSEQ_W-1:0]     rowseq;
    logic [LB_LINE_W-1:0]    line;
    logic [LB_LINE_W-1:0]    row_line;
    logic [BX_W-1:0]         bx;
    logic [BY_W-1:0]         by;
    logic [BLOCK_LINE_W-1:0] block_line;
    logic [2:0]              pair;
    logic                    block16;
    logic                    in_frame;    // the line lies inside the frame
    logic                    line_last;
    logic                    block_last;
    logic                    row_last;
    logic                    frame_last;
    logic                    last_row;    // the block row is the frame's last
  } side_t;

  // one block line for the line buffer, or a marker for a line below the frame
  typedef struct packed {
    logic                 write;
    logic [LB_LINE_W-1:0] line;
    logic [LB_WORD_W-1:0] word;
    logic [WORD_W-1:0]    wdata;
    row_t                 row;
    logic                 row_first;  // first line of the row's first word
    logic                 word_last;  // last line of the word's last block
    logic                 frame_end;
  } wb_entry_t;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                               advance;

  // input sideband
  logic                               beat_block16;
  logic         [          DIM_W-1:0] beat_height;
  logic         [           BY_W-1:0] beat_blocks_y;
  logic         [                8:0] beat_weight;
  logic                               beat_mean;
  logic         [        LB_LINE_W:0] line_diff;
  logic         [      LB_LINE_W-1:0] block_line_full;
  logic         [               31:0] beat_y;
  side_t                              side_in;

  // sideband and lane shift registers
  logic         [    SIDE_STAGES-1:0] side_valid_r;
  side_t                              side_r           [   SIDE_STAGES];
  pixel_t       [          LANES-1:0] cur_r            [MEDIAN_LATENCY];
  logic         [                8:0] weight_r         [MEDIAN_LATENCY];

  // lanes
  logic         [          LANES-1:0] median_valid;
  pixel_t       [          LANES-1:0] median;
  logic         [          LANES-1:0] blend_valid;
  pixel_t       [          LANES-1:0] blend_pixel;

  // word assembly
  side_t                              tail;
  logic                               tail_valid;
  logic                               take;
  logic         [         BEAT_W-1:0] beat_pixels;
  logic         [  WORD_W-BEAT_W-1:0] acc_r;
  logic         [         WORD_W-1:0] full_word;
  logic         [         HALF_W-1:0] half_word;
  logic         [         HALF_W-1:0] pair_r           [    PAIR_LINES];
  logic                               store_half;
  logic                               make_entry;
  wb_entry_t                          entry;

  // write-back queue
  logic                               wb_fifo_ready;
  logic                               wb_valid;
  wb_entry_t                          wb_head;
  logic                               wb_pop;
  logic         [       ROWSEQ_W-1:0] row_distance;
  logic                               word_read;

  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, flow control uses the ready output.
  logic         [WB_FIFO_COUNT_W-1:0] wb_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // outputs
  logic                               row_start_r;
  row_t                               row_r;
  wb_progress_t                       progress_r;
  logic                               frame_filtered_r;
  logic         [          CTX_W-1:0] frame_ctx_r;

  // ===========================================================================
  // Pipeline advance
  // ===========================================================================

  // Only a line end adds to the queue, so the pipeline holds while a line end
  // waits at the tail and the queue is full.
  assign tail          = side_r[SIDE_STAGES-1];
  assign tail_valid    = side_valid_r[SIDE_STAGES-1];
  assign advance       = !(tail_valid && tail.line_last && !wb_fifo_ready);
  assign take          = advance && tail_valid;

  assign o_beat_ready  = advance;

  // ===========================================================================
  // Input sideband
  // ===========================================================================

  assign beat_block16  = i_ctx_table[i_beat.ctx].cfg.block16;
  assign beat_height   = i_ctx_table[i_beat.ctx].cfg.height;
  assign beat_blocks_y = i_ctx_table[i_beat.ctx].geom.blocks_y;
  assign beat_weight   = i_ctx_table[i_beat.ctx].cfg.weight;
  assign beat_mean     = i_ctx_table[i_beat.ctx].cfg.angles >= ANGLES_W'(2);

  // ring lines wrap at 48, so a block line can have a lower index than the
  // first line of its row
  always_comb begin
    line_diff = {1'b0, i_beat.line} - {1'b0, i_beat.row_line};
    if (line_diff[LB_LINE_W]) begin
      block_line_full = line_diff[LB_LINE_W-1:0] + LB_LINE_W'(LB_LINES);
    end else begin
      block_line_full = line_diff[LB_LINE_W-1:0];
    end
  end

  assign beat_y = (32'(i_beat.by) << (beat_block16 ? 4 : 3)) + 32'(block_line_full);

  always_comb begin
    side_in            = '0;
    side_in.ctx        = i_beat.ctx;
    side_in.rowseq     = i_beat.rowseq;
    side_in.line       = i_beat.line;
    side_in.row_line   = i_beat.row_line;
    side_in.bx         = i_beat.bx;
    side_in.by         = i_beat.by;
    side_in.block_line = block_line_full[BLOCK_LINE_W-1:0];
    side_in.pair       = i_beat.pair;
    side_in.block16    = beat_block16;
    side_in.in_frame   = beat_y < 32'(beat_height);
    side_in.line_last  = i_beat.line_last;
    side_in.block_last = i_beat.block_last;
    side_in.row_last   = i_beat.row_last;
    side_in.frame_last = i_beat.frame_last;
    side_in.last_row   = (i_beat.by == beat_blocks_y - 1'b1);
  end

  // ===========================================================================
  // Sideband shift registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_valid_r <= '0;
    end else if (advance) begin
      side_valid_r <= {side_valid_r[SIDE_STAGES-2:0], i_beat_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      side_r[0]   <= side_in;
      cur_r[0]    <= i_beat.cur;
      weight_r[0] <= beat_weight;
      for (int stage = 1; stage < SIDE_STAGES; stage++) begin
        side_r[stage] <= side_r[stage-1];
      end
      for (int stage = 1; stage < MEDIAN_LATENCY; stage++) begin
        cur_r[stage]    <= cur_r[stage-1];
        weight_r[stage] <= weight_r[stage-1];
      end
    end
  end

  // ===========================================================================
  // Median and blend lanes
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    vtnr_median u_median (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_advance   (advance),
        .i_valid     (i_beat_valid),
        .i_mean      (beat_mean),
        .i_cur       (i_beat.cur[lane]),
        .i_cand      (i_beat.cand[lane]),
        .i_cand_valid(i_beat.cand_valid[lane]),
        .o_valid     (median_valid[lane]),
        .o_median    (median[lane])
    );

    vtnr_blend u_blend (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_advance(advance),
        .i_valid  (median_valid[lane]),
        .i_median (median[lane]),
        .i_cur    (cur_r[MEDIAN_LATENCY-1][lane]),
        .i_weight (weight_r[MEDIAN_LATENCY-1]),
        .o_valid  (blend_valid[lane]),
        .o_pixel  (blend_pixel[lane])
    );
  end

  // ===========================================================================
  // Word assembly
  // ===========================================================================

  // Beats shift in from the top, so at a line end the first pair of the line
  // sits in the lowest bits of the full word (B = 16) or the half (B = 8).
  assign beat_pixels = blend_pixel;
  assign full_word   = {beat_pixels, acc_r};
  assign half_word   = {beat_pixels, acc_r[WORD_W-BEAT_W-1:HALF_W]};

  always_ff @(posedge i_clk) begin
    if (take) begin
      acc_r <= full_word[WORD_W-1:BEAT_W];
    end
  end

  // The even block of a pair waits in pair_r until its odd partner arrives.
  // The last block of a row with an odd count has no partner.
  assign store_half = !tail.block16 && !tail.bx[0] && !tail.row_last;
  assign make_entry = take && tail.line_last && !store_half;

  always_ff @(posedge i_clk) begin
    if (take && tail.line_last && store_half) begin
      pair_r[tail.block_line[2:0]] <= half_word;
    end
  end

  always_comb begin
    entry                = '0;
    entry.write          = tail.in_frame;
    entry.line           = tail.line;
    entry.row.ctx        = tail.ctx;
    entry.row.by         = tail.by;
    entry.row.rowseq     = tail.rowseq;
    entry.row.lb_line    = tail.row_line;
    entry.row.frame_last = tail.last_row;
    entry.word_last      = tail.block_last;
    entry.frame_end      = tail.frame_last && tail.block_last;
    if (tail.block16) begin
      entry.word  = tail.bx[LB_WORD_W-1:0];
      entry.wdata = full_word;
    end else begin
      entry.word = tail.bx[LB_WORD_W:1];
      if (tail.bx[0]) begin
        entry.wdata = {half_word, pair_r[tail.block_line[2:0]]};
      end else begin
        entry.wdata = {HALF_W'(0), half_word};
      end
    end
    entry.row_first = (entry.word == '0) && (tail.block_line == '0);
  end

  // ===========================================================================
  // Write-back queue
  // ===========================================================================

  vtnr_fifo #(
      .WIDTH($bits(wb_entry_t)),
      .DEPTH(WB_FIFO_DEPTH)
  ) u_wb_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(make_entry),
      .o_ready(wb_fifo_ready),
      .i_data (entry),
      .o_valid(wb_valid),
      .i_ready(wb_pop),
      .o_data (wb_head),
      .o_count(wb_fifo_count)
  );

  // A word may be overwritten once the write-out has read it: every earlier
  // row is read, and strips below strips_read of the current row.
  assign row_distance = i_wo_progress.rowseq - wb_head.row.rowseq;
  assign word_read    = (row_distance != '0 && !row_distance[ROWSEQ_W-1])
                     || (row_distance == '0
                         && STRIP_W'(wb_head.word) < i_wo_progress.strips_read);

  assign o_lb_req_valid = wb_valid && wb_head.write && word_read;
  assign wb_pop = wb_valid && (!wb_head.write || (word_read && i_lb_req_ready));

  always_comb begin
    o_lb_req       = '0;
    o_lb_req.write = 1'b1;
    o_lb_req.line  = wb_head.line;
    o_lb_req.word  = wb_head.word;
    o_lb_req.wdata = wb_head.wdata;
  end

  // ===========================================================================
  // Row start, progress and frame pulses
  // ===========================================================================

  // Progress counts a word once its last block line leaves the queue. A read
  // granted after that write returns the new word, because the line buffer
  // serves requests in grant order.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_start_r      <= 1'b0;
      row_r            <= '0;
      progress_r       <= '0;
      frame_filtered_r <= 1'b0;
      frame_ctx_r      <= '0;
    end else begin
      row_start_r      <= wb_pop && wb_head.row_first;
      frame_filtered_r <= wb_pop && wb_head.frame_end;
      if (wb_pop && wb_head.row_first) begin
        row_r <= wb_head.row;
      end
      if (wb_pop && wb_head.word_last) begin
        progress_r.rowseq        <= wb_head.row.rowseq;
        progress_r.words_written <= STRIP_W'(wb_head.word) + 1'b1;
      end
      if (wb_pop && wb_head.frame_end) begin
        frame_ctx_r <= wb_head.row.ctx;
      end
    end
  end

  assign o_row_start          = row_start_r;
  assign o_row                = row_r;
  assign o_wb_progress        = progress_r;
  assign o_frame_filtered     = frame_filtered_r;
  assign o_frame_filtered_ctx = frame_ctx_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [     2:0] pair_expect_r;
  logic [BX_W-1:0] pair_bx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_expect_r <= '0;
      pair_bx_r     <= '0;
    end else if (take) begin
      pair_expect_r <= tail.line_last ? '0 : pair_expect_r + 1'b1;
      if (tail.line_last && store_half) begin
        pair_bx_r <= tail.bx;
      end
    end
  end

  a_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> tail.pair == pair_expect_r);
  a_line_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> tail.line_last == (tail.pair == (tail.block16 ? 3'd7 : 3'd3)));
  a_pair_partner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && tail.line_last && !tail.block16 && tail.bx[0] |-> pair_bx_r == tail.bx - 1'b1);
  a_lane_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    median_valid == {LANES{side_valid_r[MEDIAN_LATENCY-1]}}
    && blend_valid == {LANES{tail_valid}});
  a_wb_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) make_entry |-> wb_fifo_ready);
  a_wb_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_req_valid && i_lb_req_ready |-> word_read);
  a_progress_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_pop && wb_head.word_last && wb_head.word != '0 |->
      wb_head.row.rowseq == progress_r.rowseq
      && STRIP_W'(wb_head.word) == progress_r.words_written);
  a_progress_next_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_pop && wb_head.word_last && wb_head.word == '0 && progress_r.words_written != '0 |->
      wb_head.row.rowseq == progress_r.rowseq + 1'b1);
  a_frame_last_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && tail.frame_last |-> tail.last_row);
  a_row_start_first_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_pop && wb_head.row_first |-> wb_head.word == '0 && wb_head.write);
  a_wb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_req_valid && !i_lb_req_ready |=> o_lb_req_valid && $stable(
      o_lb_req
  ));
`endif

endmodule
