// =============================================================================
// vtnr_input.sv : video input, frame-length repair and decimation
// =============================================================================

module vtnr_input
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Stream video in
    input  logic                  i_s_tvalid,
    output logic                  o_s_tready,
    input  logic [   PIXEL_W-1:0] i_s_tdata,
    input  logic [TUSER_IN_W-1:0] i_s_tuser,
    input  logic                  i_s_tlast,

    // sequencer
    input  logic               i_enable,
    input  logic               i_cfg_ready,
    output logic               o_sof_req,
    output logic [STEER_W-1:0] o_sof_steer,
    input  logic               i_sof_grant,
    input  logic [  CTX_W-1:0] i_sof_ctx,
    input  ctx_t [NUM_CTX-1:0] i_ctx_table,
    output logic               o_frame_end,
    output logic [  CTX_W-1:0] o_frame_end_ctx,
    output logic               o_frame_malformed,
    output logic               o_extra_lines,
    output logic               o_row_done,
    output row_t               o_row,
    output logic               o_bsum_valid,
    input  logic               i_bsum_ready,
    output logic [  SUM_W-1:0] o_bsum,

    // line buffer writes and release
    output logic                    o_lb_req_valid,
    input  logic                    i_lb_req_ready,
    output lb_req_t                 o_lb_req,
    input  logic    [LINESEQ_W-1:0] i_emit_lines,
    input  logic    [LINESEQ_W-1:0] i_wo_lines,
    input  logic                    i_px_sent,

    // decimated lines to DRAM
    output logic                     o_dec_req_valid,
    input  logic                     i_dec_req_ready,
    output dma_wr_req_t              o_dec_req,
    output logic                     o_dec_data_valid,
    input  logic                     i_dec_data_ready,
    output logic        [WORD_W-1:0] o_dec_data,

    // current decimated lines to the coarse estimator, never stalled
    output logic      o_cur_dec_valid,
    output dec_beat_t o_cur_dec
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LB_FIFO_DEPTH = 4;
  localparam int unsigned DEC_REQ_DEPTH = 4;
  localparam int unsigned DEC_DATA_DEPTH = MAX_WIDTH / (DEC_FACTOR * STRIP_PIXELS);
  localparam int unsigned BSUM_DEPTH = 2 * MAX_WIDTH / 8;
  localparam int unsigned CREDIT_W = $clog2(BSUM_DEPTH + 1);
  localparam int unsigned LB_COUNT_W = $clog2(LB_FIFO_DEPTH + 1);
  localparam int unsigned LB_ENTRY_W = 1 + $bits(row_t) + LINESEQ_W + $bits(lb_req_t);
  localparam int unsigned LANE_W = $clog2(STRIP_PIXELS);

  typedef enum logic [2:0] {
    S_IDLE,
    S_SOF,
    S_LOAD,
    S_START,
    S_FRAME,
    S_FILL,
    S_DROP
  } state_e;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // slice head
  logic                                        sof_seen;
  logic                                        beat_valid;
  logic                                        beat_user;
  logic                                        beat_last;
  logic        [     PIXEL_W-1:0]              beat_data;

  // port state
  state_e                                      state_r;
  state_e                                      state_nxt;
  logic        [       CTX_W-1:0]              ctx_r;
  logic                                        first_r;
  logic                                        malformed_r;
  logic                                        malformed_nxt;
  logic                                        fill_frame_r;
  logic                                        fill_frame_nxt;
  logic                                        drop_last_r;
  logic                                        drop_last_nxt;
  logic                                        after_frame_r;
  logic                                        after_frame_nxt;
  logic                                        extra_done_r;
  logic                                        extra_done_nxt;

  // frame settings
  /* verilator lint_off UNUSEDSIGNAL */
  // The stage takes only the size, depth and decimated layout of a context.
  ctx_t                                        ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      SLOT_W-1:0]              frm_slot_r;
  logic        [       DIM_W-1:0]              frm_width_m1_r;
  logic        [       DIM_W-1:0]              frm_height_m1_r;
  logic                                        frm_block16_r;
  logic        [     PIXEL_W-1:0]              frm_mask_r;
  logic        [            31:0]              frm_limit_r;
  logic        [        BY_W-1:0]              frm_blocks_y_m1_r;
  logic        [  DEC_BEAT_W-1:0]              frm_dec_stride_r;
  logic        [      ADDR_W-1:0]              dec_addr_r;
  logic        [      ADDR_W-1:0]              dec_addr_next_r;
  logic                                        last_line_r;
  logic        [   LB_LINE_W-1:0]              block_lines;

  // position
  logic        [       DIM_W-1:0]              x_r;
  logic        [       DIM_W-1:0]              y_r;
  logic        [        BY_W-1:0]              by_r;
  logic        [    ROWSEQ_W-1:0]              rowseq_r;
  logic        [   LINESEQ_W-1:0]              line_seq_r;
  logic        [   LINESEQ_W-1:0]              row_seq_r;
  logic        [   LB_LINE_W-1:0]              ring_line_r;
  logic        [   LB_LINE_W-1:0]              ring_row_r;
  logic        [   LINESEQ_W-1:0]              next_line_seq;
  logic        [   LB_LINE_W-1:0]              next_ring_line;
  logic        [   LINESEQ_W-1:0]              next_row_seq;
  logic        [   LB_LINE_W-1:0]              next_ring_row;

  // pixel flags
  logic                                        line_end;
  logic                                        last_line;
  logic                                        word_end;
  logic                                        block_last;
  logic                                        row_line_last;
  logic                                        dec_line_out;
  logic                                        dec_beat_end;
  logic                                        dec_line_end;

  // flow control
  logic                                        go;
  logic                                        take;
  logic                                        accept;
  logic                                        write_pixel;
  logic                                        fill_pixel;
  logic        [     PIXEL_W-1:0]              pixel;
  logic                                        frame_done;
  logic                                        advance_line;
  logic                                        ring_ok_r;
  logic                                        ring_ok_same;
  logic                                        ring_ok_next;
  logic        [            31:0]              inflight_r;
  logic        [            31:0]              inflight_base;
  logic                                        inflight_ok_r;
  logic        [  LB_COUNT_W-1:0]              lb_credit_r;
  logic        [    CREDIT_W-1:0]              bsum_credit_r;
  logic        [    CREDIT_W-1:0]              dec_data_credit_r;
  logic        [    CREDIT_W-1:0]              dec_req_credit_r;
  logic                                        lb_pop;
  logic                                        bsum_pop;
  logic                                        dec_data_pop;
  logic                                        dec_req_pop;

  // pixel stage
  logic                                        px_valid_r;
  logic        [     PIXEL_W-1:0]              px_pix_r;
  logic        [       DIM_W-1:0]              px_x_r;
  logic                                        px_word_end_r;
  logic                                        px_row_end_r;
  logic        [   LB_LINE_W-1:0]              px_line_r;
  logic        [   LINESEQ_W-1:0]              px_line_seq_r;
  row_t                                        px_row_r;
  logic        [        BX_W-1:0]              px_bx_r;
  logic                                        px_block_first_r;
  logic                                        px_block_last_r;
  logic        [             3:0]              px_block_copies_r;
  logic                                        px_row_first_r;
  logic                                        px_row_last_r;
  logic        [             4:0]              px_row_weight_r;
  logic                                        px_group_first_r;
  logic                                        px_group_last_r;
  logic        [             1:0]              px_group_copies_r;
  logic                                        px_dec_first_r;
  logic                                        px_dec_out_r;
  logic        [             2:0]              px_dec_weight_r;
  logic                                        px_line_end_r;
  dma_wr_req_t                                 px_dec_req_r;

  // line words
  logic        [STRIP_PIXELS-1:0][PIXEL_W-1:0] word_r;
  logic        [STRIP_PIXELS-1:0][PIXEL_W-1:0] word;
  lb_req_t                                     lb_push_req;
  logic                                        lb_fifo_ready;
  logic        [  LB_COUNT_W-1:0]              lb_fifo_count;
  logic                                        lb_head_row_end;
  row_t                                        lb_head_row;
  logic        [   LINESEQ_W-1:0]              lb_head_line_seq;
  logic                                        row_done_r;
  row_t                                        row_r;
  logic                                        frame_end_r;
  logic                                        frame_malformed_r;
  logic                                        extra_lines_r;

  // ===========================================================================
  // Pixel position flags
  // ===========================================================================

  assign line_end = (x_r == frm_width_m1_r);
  assign last_line = last_line_r;
  assign word_end = (&x_r[3:0]) || line_end;
  assign block_last = (frm_block16_r ? (&x_r[3:0]) : (&x_r[2:0])) || line_end;
  assign row_line_last = (frm_block16_r ? (&y_r[3:0]) : (&y_r[2:0])) || last_line;
  assign dec_line_out = (&y_r[1:0]) || last_line;
  assign dec_beat_end = dec_line_out && ((&x_r[5:0]) || line_end);
  assign dec_line_end = dec_line_out && line_end;
  assign block_lines = frm_block16_r ? LB_LINE_W'(16) : LB_LINE_W'(8);

  // ===========================================================================
  // Flow control
  // ===========================================================================

  // A pixel that completes a line word, a block sum or a decimated beat is
  // written only while its FIFO has a free entry counted from the port.
  assign go = ring_ok_r && inflight_ok_r
           && !(word_end && (lb_credit_r == LB_COUNT_W'(LB_FIFO_DEPTH)))
           && !(block_last && row_line_last && (bsum_credit_r == CREDIT_W'(BSUM_DEPTH)))
           && !(dec_beat_end && (dec_data_credit_r == CREDIT_W'(DEC_DATA_DEPTH)))
           && !(dec_line_end && (dec_req_credit_r == CREDIT_W'(DEC_REQ_DEPTH)));

  // TUSER reaches the take through one gate so that a start of frame is never
  // taken before its grant. A TUSER beat past the width of a complete line is
  // a dropped pixel like any other.
  always_comb begin
    case (state_r)
      S_IDLE:  take = i_enable && i_cfg_ready && !beat_user;
      S_FRAME: take = go && (first_r || !beat_user);
      S_DROP:  take = 1'b1;
      default: take = 1'b0;
    endcase
  end

  assign accept       = beat_valid && take;
  assign fill_pixel   = (state_r == S_FILL) && go;
  assign write_pixel  = ((state_r == S_FRAME) && accept) || fill_pixel;
  assign pixel        = fill_pixel ? '0 : (beat_data & frm_mask_r);
  assign frame_done   = write_pixel && line_end && last_line;
  assign advance_line = write_pixel && line_end;

  // ===========================================================================
  // Stream register slice
  // ===========================================================================

  vtnr_input_slice u_slice (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_s_tvalid (i_s_tvalid),
      .o_s_tready (o_s_tready),
      .i_s_tdata  (i_s_tdata),
      .i_s_tuser  (i_s_tuser),
      .i_s_tlast  (i_s_tlast),
      .i_idle     (state_r == S_IDLE),
      .i_start_ok (i_enable && i_cfg_ready),
      .i_idle_nxt (state_nxt == S_IDLE),
      .i_open_nxt (state_nxt inside {S_FRAME, S_DROP}),
      .o_valid    (beat_valid),
      .i_take     (take),
      .o_user     (beat_user),
      .o_last     (beat_last),
      .o_data     (beat_data),
      .o_sof_seen (sof_seen),
      .o_sof_steer(o_sof_steer)
  );

  // ===========================================================================
  // Port state machine
  // ===========================================================================

  always_comb begin
    state_nxt       = state_r;
    malformed_nxt   = malformed_r;
    fill_frame_nxt  = fill_frame_r;
    drop_last_nxt   = drop_last_r;
    after_frame_nxt = after_frame_r;
    extra_done_nxt  = extra_done_r;

    case (state_r)
      S_IDLE: begin
        if (accept && after_frame_r) begin
          extra_done_nxt = 1'b1;
        end
        if (sof_seen) begin
          state_nxt = S_SOF;
        end
      end

      S_SOF: begin
        if (i_sof_grant) begin
          state_nxt = S_LOAD;
        end
      end

      S_LOAD: begin
        state_nxt = S_START;
      end

      S_START: begin
        state_nxt       = S_FRAME;
        malformed_nxt   = 1'b0;
        after_frame_nxt = 1'b0;
        extra_done_nxt  = 1'b0;
      end

      S_FRAME: begin
        if (accept) begin
          if (line_end && !beat_last) begin
            // line longer than the width
            malformed_nxt = 1'b1;
            state_nxt     = S_DROP;
            drop_last_nxt = last_line;
          end else if (line_end && last_line) begin
            state_nxt = S_IDLE;
          end else if (!line_end && beat_last) begin
            // line shorter than the width
            malformed_nxt  = 1'b1;
            state_nxt      = S_FILL;
            fill_frame_nxt = 1'b0;
          end
        end else if (beat_valid && beat_user && !first_r) begin
          // start of frame before the last line
          malformed_nxt  = 1'b1;
          state_nxt      = S_FILL;
          fill_frame_nxt = 1'b1;
        end
      end

      S_FILL: begin
        if (fill_pixel && line_end) begin
          if (last_line) begin
            state_nxt = S_IDLE;
          end else if (!fill_frame_r) begin
            state_nxt = S_FRAME;
          end
        end
      end

      S_DROP: begin
        if (accept && beat_last) begin
          state_nxt = drop_last_r ? S_IDLE : S_FRAME;
        end
      end

      default: begin
        state_nxt = S_IDLE;
      end
    endcase

    if (frame_done) begin
      after_frame_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= S_IDLE;
      ctx_r         <= '0;
      first_r       <= 1'b0;
      malformed_r   <= 1'b0;
      fill_frame_r  <= 1'b0;
      drop_last_r   <= 1'b0;
      after_frame_r <= 1'b0;
      extra_done_r  <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      malformed_r   <= malformed_nxt;
      fill_frame_r  <= fill_frame_nxt;
      drop_last_r   <= drop_last_nxt;
      after_frame_r <= after_frame_nxt;
      extra_done_r  <= extra_done_nxt;
      if (state_r == S_SOF && i_sof_grant) begin
        ctx_r <= i_sof_ctx;
      end
      if (state_r == S_START) begin
        first_r <= 1'b1;
      end else if (accept) begin
        first_r <= 1'b0;
      end
    end
  end

  assign o_sof_req = (state_r == S_SOF);

  // ===========================================================================
  // Frame settings
  // ===========================================================================

  assign ctx = i_ctx_table[ctx_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frm_slot_r        <= '0;
      frm_width_m1_r    <= DIM_W'(MIN_SIZE - 1);
      frm_height_m1_r   <= DIM_W'(MIN_SIZE - 1);
      frm_block16_r     <= 1'b1;
      frm_mask_r        <= '0;
      frm_limit_r       <= '0;
      frm_blocks_y_m1_r <= '0;
      frm_dec_stride_r  <= '0;
    end else if (state_r == S_LOAD) begin
      frm_slot_r        <= ctx.slot;
      frm_width_m1_r    <= ctx.cfg.width - 1'b1;
      frm_height_m1_r   <= ctx.cfg.height - 1'b1;
      frm_block16_r     <= ctx.cfg.block16;
      frm_mask_r        <= depth_mask(ctx.cfg.depth);
      frm_limit_r       <= ctx.geom.inflight_limit;
      frm_blocks_y_m1_r <= ctx.geom.blocks_y - 1'b1;
      frm_dec_stride_r  <= ctx.geom.dec_stride;
    end
  end

  // decimated line address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_addr_r <= '0;
    end else if (state_r == S_LOAD) begin
      dec_addr_r <= {slot_base_of(ctx.cfg, ctx.slot) + PAGE_W'(ctx.geom.dec_offset), PAGE_BITS'(0)};
    end else if (write_pixel && dec_line_end) begin
      dec_addr_r <= dec_addr_next_r;
    end
  end

  // The next line's address is formed a line ahead, so the add stays off the
  // path from the pixel position to the address register.
  always_ff @(posedge i_clk) begin
    dec_addr_next_r <= dec_addr_r + ADDR_W'({frm_dec_stride_r, 5'b0});
  end

  // ===========================================================================
  // Position and line ring
  // ===========================================================================

  // Every block row takes block_lines ring lines, even a short last row.
  always_comb begin
    next_row_seq   = row_seq_r + LINESEQ_W'(block_lines);
    next_ring_row  = ring_row_r + block_lines;
    next_ring_line = ring_line_r + 1'b1;
    if (32'(next_ring_row) >= LB_LINES) begin
      next_ring_row = next_ring_row - LB_LINE_W'(LB_LINES);
    end
    if (32'(next_ring_line) >= LB_LINES) begin
      next_ring_line = next_ring_line - LB_LINE_W'(LB_LINES);
    end
    next_line_seq = row_line_last ? next_row_seq : line_seq_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_r         <= '0;
      y_r         <= '0;
      by_r        <= '0;
      rowseq_r    <= '0;
      line_seq_r  <= '0;
      row_seq_r   <= '0;
      ring_line_r <= '0;
      ring_row_r  <= '0;
    end else if (state_r == S_START) begin
      x_r  <= '0;
      y_r  <= '0;
      by_r <= '0;
    end else if (write_pixel) begin
      if (!line_end) begin
        x_r <= x_r + 1'b1;
      end else begin
        x_r <= '0;
        y_r <= y_r + 1'b1;
        if (row_line_last) begin
          by_r        <= by_r + 1'b1;
          rowseq_r    <= rowseq_r + 1'b1;
          line_seq_r  <= next_row_seq;
          row_seq_r   <= next_row_seq;
          ring_line_r <= next_ring_row;
          ring_row_r  <= next_ring_row;
        end else begin
          line_seq_r  <= line_seq_r + 1'b1;
          ring_line_r <= next_ring_line;
        end
      end
    end
  end

  // Last-line flag, registered as the line advances so that the compare of
  // the line count stays off the pixel write path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_line_r <= 1'b0;
    end else if (state_r == S_START) begin
      last_line_r <= (frm_height_m1_r == '0);
    end else if (write_pixel && line_end) begin
      last_line_r <= ((y_r + 1'b1) == frm_height_m1_r);
    end
  end

  // ring line free for the line of the next pixel
  assign ring_ok_same = (LINESEQ_W'(line_seq_r - i_emit_lines) < LINESEQ_W'(LB_LINES))
                     && (LINESEQ_W'(line_seq_r - i_wo_lines) < LINESEQ_W'(LB_LINES));
  assign ring_ok_next = (LINESEQ_W'(next_line_seq - i_emit_lines) < LINESEQ_W'(LB_LINES))
                     && (LINESEQ_W'(next_line_seq - i_wo_lines) < LINESEQ_W'(LB_LINES));

  // pixels written and not yet sent at the output port, counted before the
  // pixel of this cycle
  assign inflight_base = inflight_r - 32'(i_px_sent);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_ok_r     <= 1'b0;
      inflight_r    <= '0;
      inflight_ok_r <= 1'b0;
    end else begin
      ring_ok_r <= advance_line ? ring_ok_next : ring_ok_same;
      inflight_r <= inflight_base + 32'(write_pixel);
      inflight_ok_r <= write_pixel ? (inflight_base + 1 < frm_limit_r)
                                   : (inflight_base < frm_limit_r);
    end
  end

  // ===========================================================================
  // FIFO credits
  // ===========================================================================

  assign lb_pop       = o_lb_req_valid && i_lb_req_ready;
  assign bsum_pop     = o_bsum_valid && i_bsum_ready;
  assign dec_data_pop = o_dec_data_valid && i_dec_data_ready;
  assign dec_req_pop  = o_dec_req_valid && i_dec_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_credit_r       <= '0;
      bsum_credit_r     <= '0;
      dec_data_credit_r <= '0;
      dec_req_credit_r  <= '0;
    end else begin
      lb_credit_r <= lb_credit_r + LB_COUNT_W'(write_pixel && word_end) - LB_COUNT_W'(lb_pop);
      bsum_credit_r <= bsum_credit_r + CREDIT_W'(write_pixel && block_last && row_line_last)
                     - CREDIT_W'(bsum_pop);
      dec_data_credit_r <= dec_data_credit_r + CREDIT_W'(write_pixel && dec_beat_end)
                         - CREDIT_W'(dec_data_pop);
      dec_req_credit_r <= dec_req_credit_r + CREDIT_W'(write_pixel && dec_line_end)
                        - CREDIT_W'(dec_req_pop);
    end
  end

  // ===========================================================================
  // Pixel stage
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      px_valid_r <= 1'b0;
    end else begin
      px_valid_r <= write_pixel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_pixel) begin
      px_pix_r              <= pixel;
      px_x_r                <= x_r;
      px_word_end_r         <= word_end;
      px_row_end_r          <= line_end && row_line_last;
      px_line_r             <= ring_line_r;
      px_line_seq_r         <= line_seq_r;
      px_row_r.ctx          <= ctx_r;
      px_row_r.by           <= by_r;
      px_row_r.rowseq       <= rowseq_r;
      px_row_r.lb_line      <= ring_row_r;
      px_row_r.dec_group    <= row_seq_r[DEC_GROUP_W+1:2];
      px_row_r.frame_last   <= (by_r == frm_blocks_y_m1_r);
      px_bx_r               <= frm_block16_r ? BX_W'(x_r >> 4) : BX_W'(x_r >> 3);
      px_block_first_r      <= frm_block16_r ? (x_r[3:0] == '0) : (x_r[2:0] == '0);
      px_block_last_r       <= block_last;
      px_block_copies_r     <= !line_end ? 4'd0 : frm_block16_r ? ~x_r[3:0] : {1'b0, ~x_r[2:0]};
      px_row_first_r        <= frm_block16_r ? (y_r[3:0] == '0) : (y_r[2:0] == '0);
      px_row_last_r         <= row_line_last;
      px_row_weight_r       <= frm_block16_r ? 5'd16 - 5'(y_r[3:0]) : 5'd8 - 5'(y_r[2:0]);
      px_group_first_r      <= (x_r[1:0] == '0);
      px_group_last_r       <= (&x_r[1:0]) || line_end;
      px_group_copies_r     <= line_end ? ~x_r[1:0] : 2'd0;
      px_dec_first_r        <= (y_r[1:0] == '0);
      px_dec_out_r          <= dec_line_out;
      px_dec_weight_r       <= 3'd4 - 3'(y_r[1:0]);
      px_line_end_r         <= line_end;
      px_dec_req_r.addr     <= dec_addr_r;
      px_dec_req_r.beats    <= REQ_BEATS_W'(frm_dec_stride_r);
      px_dec_req_r.ctx      <= ctx_r;
      px_dec_req_r.slot     <= frm_slot_r;
      px_dec_req_r.row      <= by_r;
      px_dec_req_r.row_last <= row_line_last;
    end
  end

  // ===========================================================================
  // Line words
  // ===========================================================================

  // Lanes at and above the pixel take its value, which leaves copies of pixel
  // W-1 past the end of a line.
  always_comb begin
    for (int lane = 0; lane < STRIP_PIXELS; lane++) begin
      if (lane < 32'(px_x_r[LANE_W-1:0])) begin
        word[lane] = word_r[lane];
      end else begin
        word[lane] = px_pix_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (px_valid_r) begin
      word_r <= word;
    end
  end

  assign lb_push_req.write = 1'b1;
  assign lb_push_req.line  = px_line_r;
  assign lb_push_req.word  = LB_WORD_W'(px_x_r >> LANE_W);
  assign lb_push_req.wdata = word;

  vtnr_fifo #(
      .WIDTH(LB_ENTRY_W),
      .DEPTH(LB_FIFO_DEPTH)
  ) u_lb_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(px_valid_r && px_word_end_r),
      .o_ready(lb_fifo_ready),
      .i_data ({px_row_end_r, px_row_r, px_line_seq_r, lb_push_req}),
      .o_valid(o_lb_req_valid),
      .i_ready(i_lb_req_ready),
      .o_data ({lb_head_row_end, lb_head_row, lb_head_line_seq, o_lb_req}),
      .o_count(lb_fifo_count)
  );

  // ===========================================================================
  // Row and frame events
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_done_r        <= 1'b0;
      frame_end_r       <= 1'b0;
      frame_malformed_r <= 1'b0;
      extra_lines_r     <= 1'b0;
    end else begin
      row_done_r        <= lb_pop && lb_head_row_end;
      frame_end_r       <= frame_done;
      frame_malformed_r <= frame_done && (malformed_r || (state_r == S_FILL) || !beat_last);
      extra_lines_r     <= (state_r == S_IDLE) && accept && after_frame_r && !extra_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lb_pop && lb_head_row_end) begin
      row_r <= lb_head_row;
    end
  end

  assign o_row_done        = row_done_r;
  assign o_row             = row_r;
  assign o_frame_end       = frame_end_r;
  assign o_frame_end_ctx   = ctx_r;
  assign o_frame_malformed = frame_malformed_r;
  assign o_extra_lines     = extra_lines_r;

  // ===========================================================================
  // Block sums and decimator
  // ===========================================================================

  vtnr_input_bsum #(
      .OUT_DEPTH(BSUM_DEPTH)
  ) u_bsum (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (px_valid_r),
      .i_pix          (px_pix_r),
      .i_bx           (px_bx_r),
      .i_block_first  (px_block_first_r),
      .i_block_last   (px_block_last_r),
      .i_column_copies(px_block_copies_r),
      .i_line_first   (px_row_first_r),
      .i_line_last    (px_row_last_r),
      .i_line_weight  (px_row_weight_r),
      .o_bsum_valid   (o_bsum_valid),
      .i_bsum_ready   (i_bsum_ready),
      .o_bsum         (o_bsum)
  );

  vtnr_input_dec #(
      .DATA_DEPTH(DEC_DATA_DEPTH),
      .REQ_DEPTH (DEC_REQ_DEPTH)
  ) u_dec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (px_valid_r),
      .i_pix          (px_pix_r),
      .i_column       (DEC_W'(px_x_r >> 2)),
      .i_group_first  (px_group_first_r),
      .i_group_last   (px_group_last_r),
      .i_column_copies(px_group_copies_r),
      .i_line_first   (px_dec_first_r),
      .i_line_out     (px_dec_out_r),
      .i_line_weight  (px_dec_weight_r),
      .i_line_end     (px_line_end_r),
      .i_req          (px_dec_req_r),
      .i_ctx          (px_row_r.ctx),
      .i_group        (px_line_seq_r[DEC_GROUP_W+1:2]),
      .o_req_valid    (o_dec_req_valid),
      .i_req_ready    (i_dec_req_ready),
      .o_req          (o_dec_req),
      .o_data_valid   (o_dec_data_valid),
      .i_data_ready   (i_dec_data_ready),
      .o_data         (o_dec_data),
      .o_cur_valid    (o_cur_dec_valid),
      .o_cur          (o_cur_dec)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // TREADY held low within a frame while the limit stops pixel writes
  logic limit_stall;

  assign limit_stall = (state_r == S_FRAME) && !inflight_ok_r && !o_s_tready;

  c_limit_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) limit_stall);
  a_last_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {S_FRAME, S_FILL}) |-> (last_line_r == (y_r == frm_height_m1_r)));
  a_dec_addr_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_pixel && dec_line_end |->
      (dec_addr_next_r == dec_addr_r + ADDR_W'({frm_dec_stride_r, 5'b0})));
  a_tready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_tready);
  a_ring_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lb_pop |-> (LINESEQ_W'(lb_head_line_seq - i_emit_lines) < LINESEQ_W'(LB_LINES))
            && (LINESEQ_W'(lb_head_line_seq - i_wo_lines) < LINESEQ_W'(LB_LINES)));
  a_inflight_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_pixel |-> inflight_r < frm_limit_r);
  a_inflight_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_px_sent |-> inflight_r != '0);
  a_lb_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    px_valid_r && px_word_end_r |-> lb_fifo_ready);
  a_lb_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lb_fifo_count <= lb_credit_r);
  a_lb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_req_valid && !i_lb_req_ready |=> o_lb_req_valid && $stable(
      o_lb_req
  ));
  a_sof_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sof_req && !i_sof_grant |=> o_sof_req);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sof_grant |-> o_sof_req);
  a_sof_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sof_req |-> sof_seen);
  a_sof_steer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sof_req && !i_sof_grant |=> $stable(
      o_sof_steer
  ));
  a_tready_between_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_IDLE) && !(i_enable && i_cfg_ready) |-> !o_s_tready);
`endif

endmodule
