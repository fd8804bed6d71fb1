// =============================================================================
// vtnr_emitter.sv : raster emitter behind the write-back
// =============================================================================

module vtnr_emitter
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the frame size, block size and strip count of a context are used.
    input ctx_t         [NUM_CTX-1:0] i_ctx_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       i_row_valid,
    input row_t                       i_row,
    input wb_progress_t               i_wb_progress,

    // line buffer reads
    output logic                 o_lb_req_valid,
    input  logic                 i_lb_req_ready,
    output lb_req_t              o_lb_req,
    input  logic                 i_lb_rsp_valid,
    input  logic    [WORD_W-1:0] i_lb_rsp_data,

    // raster stream to the spatial filter
    output logic o_px_valid,
    input  logic i_px_ready,
    output px_t  o_px,

    output logic [LINESEQ_W-1:0] o_lines_released
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned ROW_FIFO_DEPTH = 8;
  localparam int unsigned ROW_FIFO_COUNT_W = $clog2(ROW_FIFO_DEPTH + 1);
  localparam int unsigned WORD_FIFO_DEPTH = 4;

  localparam int unsigned PIX_INDEX_W = $clog2(STRIP_PIXELS);
  localparam int unsigned BLOCK_LINE_W = $clog2(MAX_BLOCK);
  localparam int unsigned LINES_FREE_W = BLOCK_LINE_W + 1;
  localparam int unsigned WORD_COUNT_W = $clog2(WORD_FIFO_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = $clog2(LB_RD_LATENCY + 1);

  // what the read-out needs to know about one word
  typedef struct packed {
    logic [CTX_W-1:0]        ctx;
    logic                    sof;         // word holds pixel (0, 0)
    logic                    line_end;
    logic                    frame_end;
    logic [PIX_INDEX_W-1:0]  last_pix;    // index of the word's last pixel
    logic [LINES_FREE_W-1:0] lines_free;  // ring lines released after the word
  } tag_t;

  typedef struct packed {
    tag_t              tag;
    logic [WORD_W-1:0] data;
  } word_t;

  // ===========================================================================
  // Signals
  // ===========================================================================

  // row queue
  logic                         row_fifo_ready;
  logic                         row_fifo_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The decimated ring group of a row is for the coarse estimator only.
  row_t                         row_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         row_pop;
  logic                         row_block16;
  logic  [           DIM_W-1:0] row_width;
  logic  [           DIM_W-1:0] row_height;
  logic  [         STRIP_W-1:0] row_strips;
  logic  [                31:0] row_top;
  logic  [                31:0] row_lines_left;
  logic  [    BLOCK_LINE_W-1:0] row_last_line;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, flow control uses the ready output.
  logic  [ROW_FIFO_COUNT_W-1:0] row_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // read request generator
  logic                         gen_active_r;
  logic  [           CTX_W-1:0] gen_ctx_r;
  logic                         gen_first_row_r;
  logic                         gen_frame_last_r;
  logic                         gen_block16_r;
  logic  [       LB_LINE_W-1:0] gen_line_r;
  logic  [    BLOCK_LINE_W-1:0] gen_block_line_r;
  logic  [    BLOCK_LINE_W-1:0] gen_last_line_r;
  logic  [        ROWSEQ_W-1:0] gen_rowseq_r;
  logic  [        ROWSEQ_W-1:0] wb_distance;
  logic                         word_written;
  logic  [       LB_WORD_W-1:0] gen_word_r;
  logic  [       LB_WORD_W-1:0] gen_last_word_r;
  logic  [     PIX_INDEX_W-1:0] gen_last_pix_r;
  logic                         at_last_word;
  logic                         at_last_line;
  logic                         req_take;
  logic                         credit_ok;
  tag_t                         req_tag;

  // read latency
  logic  [   LB_RD_LATENCY-1:0] tag_valid_r;
  tag_t                         tag_r             [LB_RD_LATENCY];
  logic  [      INFLIGHT_W-1:0] inflight;

  // word queue
  logic                         word_fifo_ready;
  logic                         word_fifo_valid;
  word_t                        word_in;
  word_t                        word_head;
  logic  [    WORD_COUNT_W-1:0] word_fifo_count;

  // pixel serializer
  logic                         word_valid_r;
  logic  [          WORD_W-1:0] word_data_r;
  logic  [           CTX_W-1:0] word_ctx_r;
  logic                         word_line_end_r;
  logic                         word_frame_end_r;
  logic  [    LINES_FREE_W-1:0] word_lines_free_r;
  logic  [     PIX_INDEX_W-1:0] remain_r;
  logic                         user_r;
  logic                         px_take;
  logic                         word_done;
  logic                         word_load;

  // line release
  logic  [       LINESEQ_W-1:0] lines_released_r;

  // ===========================================================================
  // Row queue
  // ===========================================================================

  vtnr_fifo #(
      .WIDTH($bits(row_t)),
      .DEPTH(ROW_FIFO_DEPTH)
  ) u_row_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_row_valid),
      .o_ready(row_fifo_ready),
      .i_data (i_row),
      .o_valid(row_fifo_valid),
      .i_ready(row_pop),
      .o_data (row_head),
      .o_count(row_fifo_count)
  );

  // lines of the row that lie inside the frame
  assign row_block16    = i_ctx_table[row_head.ctx].cfg.block16;
  assign row_width      = i_ctx_table[row_head.ctx].cfg.width;
  assign row_height     = i_ctx_table[row_head.ctx].cfg.height;
  assign row_strips     = i_ctx_table[row_head.ctx].geom.strips;
  assign row_top        = 32'(row_head.by) << (row_block16 ? 4 : 3);
  assign row_lines_left = 32'(row_height) - row_top;

  always_comb begin
    if (row_block16) begin
      row_last_line = (row_lines_left < 32'd16) ? BLOCK_LINE_W'(row_lines_left - 1) : 4'd15;
    end else begin
      row_last_line = (row_lines_left < 32'd8) ? BLOCK_LINE_W'(row_lines_left - 1) : 4'd7;
    end
  end

  assign row_pop = !gen_active_r && row_fifo_valid;

  // ===========================================================================
  // Read request generator
  // ===========================================================================

  // The word queue keeps one entry free for every read in flight, so a
  // response always finds room.
  assign inflight = INFLIGHT_W'($countones(tag_valid_r));
  assign credit_ok = (32'(word_fifo_count) + 32'(inflight)) < WORD_FIFO_DEPTH;

  assign at_last_word = (gen_word_r == gen_last_word_r);
  assign at_last_line = (gen_block_line_r == gen_last_line_r);

  // A word is read only once the write-back of every block under it is
  // complete, so line 0 of a row follows the write-back word by word.
  assign wb_distance = i_wb_progress.rowseq - gen_rowseq_r;
  assign word_written   = (wb_distance != '0 && !wb_distance[ROWSEQ_W-1])
                       || (wb_distance == '0
                           && STRIP_W'(gen_word_r) < i_wb_progress.words_written);

  assign o_lb_req_valid = gen_active_r && credit_ok && word_written;
  assign req_take = o_lb_req_valid && i_lb_req_ready;

  always_comb begin
    o_lb_req       = '0;
    o_lb_req.write = 1'b0;
    o_lb_req.line  = gen_line_r;
    o_lb_req.word  = gen_word_r;
  end

  // The last line of a row also releases the row's lines below the frame.
  always_comb begin
    req_tag           = '0;
    req_tag.ctx       = gen_ctx_r;
    req_tag.sof       = gen_first_row_r && (gen_block_line_r == '0) && (gen_word_r == '0);
    req_tag.line_end  = at_last_word;
    req_tag.frame_end = gen_frame_last_r && at_last_line && at_last_word;
    req_tag.last_pix  = at_last_word ? gen_last_pix_r : PIX_INDEX_W'(STRIP_PIXELS - 1);
    if (at_last_word) begin
      if (at_last_line) begin
        req_tag.lines_free = (gen_block16_r ? LINES_FREE_W'(16) : LINES_FREE_W'(8))
                           - LINES_FREE_W'(gen_block_line_r);
      end else begin
        req_tag.lines_free = LINES_FREE_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r <= 1'b0;
    end else if (row_pop) begin
      gen_active_r <= 1'b1;
    end else if (req_take && at_last_word && at_last_line) begin
      gen_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_pop) begin
      gen_ctx_r        <= row_head.ctx;
      gen_rowseq_r     <= row_head.rowseq;
      gen_first_row_r  <= (row_head.by == '0);
      gen_frame_last_r <= row_head.frame_last;
      gen_block16_r    <= row_block16;
      gen_line_r       <= row_head.lb_line;
      gen_block_line_r <= '0;
      gen_last_line_r  <= row_last_line;
      gen_word_r       <= '0;
      gen_last_word_r  <= LB_WORD_W'(row_strips - 1'b1);
      gen_last_pix_r   <= PIX_INDEX_W'(row_width - 1'b1);
    end else if (req_take) begin
      if (at_last_word) begin
        gen_word_r       <= '0;
        gen_block_line_r <= gen_block_line_r + 1'b1;
        gen_line_r       <= (gen_line_r == LB_LINE_W'(LB_LINES - 1)) ? '0 : gen_line_r + 1'b1;
      end else begin
        gen_word_r <= gen_word_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Read latency
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[LB_RD_LATENCY-2:0], req_take};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0] <= req_tag;
    for (int stage = 1; stage < LB_RD_LATENCY; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
  end

  // ===========================================================================
  // Word queue
  // ===========================================================================

  assign word_in.tag  = tag_r[LB_RD_LATENCY-1];
  assign word_in.data = i_lb_rsp_data;

  vtnr_fifo #(
      .WIDTH($bits(word_t)),
      .DEPTH(WORD_FIFO_DEPTH)
  ) u_word_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_lb_rsp_valid),
      .o_ready(word_fifo_ready),
      .i_data (word_in),
      .o_valid(word_fifo_valid),
      .i_ready(word_load),
      .o_data (word_head),
      .o_count(word_fifo_count)
  );

  // ===========================================================================
  // Pixel serializer
  // ===========================================================================

  // The next word loads in the cycle the last pixel of the current one is
  // taken, so lines and words follow each other without a gap.
  assign px_take   = word_valid_r && i_px_ready;
  assign word_done = px_take && (remain_r == '0);
  assign word_load = word_fifo_valid && (!word_valid_r || word_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
      user_r       <= 1'b0;
    end else if (word_load) begin
      word_valid_r <= 1'b1;
      user_r       <= word_head.tag.sof;
    end else if (word_done) begin
      word_valid_r <= 1'b0;
      user_r       <= 1'b0;
    end else if (px_take) begin
      user_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_load) begin
      word_data_r       <= word_head.data;
      word_ctx_r        <= word_head.tag.ctx;
      word_line_end_r   <= word_head.tag.line_end;
      word_frame_end_r  <= word_head.tag.frame_end;
      word_lines_free_r <= word_head.tag.lines_free;
      remain_r          <= word_head.tag.last_pix;
    end else if (px_take) begin
      word_data_r <= {PIXEL_W'(0), word_data_r[WORD_W-1:PIXEL_W]};
      remain_r    <= remain_r - 1'b1;
    end
  end

  // Valid is forced low in the cycle reset is sampled, because the spatial
  // filter passes it straight to the video port when it is disabled.
  assign o_px_valid = word_valid_r && i_rst_n;

  always_comb begin
    o_px      = '0;
    o_px.ctx  = word_ctx_r;
    o_px.sof  = user_r;
    o_px.eol  = word_line_end_r && (remain_r == '0);
    o_px.eof  = word_frame_end_r && (remain_r == '0);
    o_px.data = word_data_r[PIXEL_W-1:0];
  end

  // ===========================================================================
  // Line release
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_released_r <= '0;
    end else if (word_done && word_line_end_r) begin
      lines_released_r <= lines_released_r + LINESEQ_W'(word_lines_free_r);
    end
  end

  assign o_lines_released = lines_released_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic                rowseq_seen_r;
  logic [ROWSEQ_W-1:0] rowseq_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rowseq_seen_r <= 1'b0;
      rowseq_next_r <= '0;
    end else if (row_pop) begin
      rowseq_seen_r <= 1'b1;
      rowseq_next_r <= row_head.rowseq + 1'b1;
    end
  end

  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_pop && rowseq_seen_r |-> row_head.rowseq == rowseq_next_r);
  a_row_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> row_fifo_ready);
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lb_rsp_valid == tag_valid_r[LB_RD_LATENCY-1]);
  a_word_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lb_rsp_valid |-> word_fifo_ready);
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_req_valid && !i_lb_req_ready |=> o_lb_req_valid && $stable(
      o_lb_req
  ));
  a_px_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_px_valid && !i_px_ready |=> o_px_valid && $stable(
      o_px
  ));
  a_row_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_pop |-> row_top < 32'(row_height));
  a_line_end_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_take && at_last_word |-> req_tag.lines_free != '0);
  a_read_after_wb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_take |-> ((i_wb_progress.rowseq == gen_rowseq_r)
      ? (STRIP_W'(gen_word_r) < i_wb_progress.words_written)
      : (ROWSEQ_W'(i_wb_progress.rowseq - gen_rowseq_r) < ROWSEQ_W'(1 << (ROWSEQ_W - 1)))));
`endif

endmodule
