// =============================================================================
// vtnr_spatial_ctrl_props.sv : line store order of the spatial filter control
// =============================================================================

module vtnr_spatial_ctrl_props
  import vtnr_pkg::*;
  import vtnr_spatial_pkg::*;
#(
    parameter int unsigned MAX_W   = 8,
    parameter int unsigned MIN_W   = 5,
    parameter int unsigned MIN_H   = 4,
    parameter int unsigned MAX_H   = 6,
    parameter int unsigned CREDITS = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_out_taken,
    input logic             i_m_tready,
    input logic             i_px_valid,
    input logic [CTX_W-1:0] i_px_ctx,
    input logic             i_px_enable,
    input logic [      3:0] i_px_width,
    input logic [      3:0] i_px_height,
    input logic             i_frame_sent
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned SIZE_W = 4;
  localparam int unsigned WORDS = MAX_W / SP_WORD_PIXELS;
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);
  localparam int unsigned TAG_W = 4;  // line numbers modulo 16
  localparam int unsigned FRAME_SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned COUNT_W = 6;

  localparam logic [SIZE_W-1:0] ONE = SIZE_W'(1);
  localparam logic [SIZE_W-1:0] TWO = SIZE_W'(2);

  typedef logic [TAG_W-1:0] tag_t;

  // a filtered frame as it was taken
  typedef struct packed {
    tag_t              base;    // line number of row 0
    logic [SIZE_W-1:0] width;
    logic [SIZE_W-1:0] height;
    logic [CTX_W-1:0]  ctx;
  } frame_rec_t;

  // a window column: output row's line number and column
  typedef struct packed {
    tag_t              line;
    logic [SIZE_W-1:0] col;
  } column_tag_t;

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic                      px_sof;
  logic                      px_eol;
  logic                      px_eof;
  logic                      o_px_ready;
  logic                      o_bypass;
  logic                      o_bypass_hold;
  logic                      o_wr_valid;
  logic    [  SP_LANE_W-1:0] o_wr_lane;
  logic    [WORD_ADDR_W-1:0] o_wr_word;
  logic    [ SP_INDEX_W-1:0] o_wr_index;
  logic                      o_wr_flush;
  logic                      o_rd_en;
  logic    [WORD_ADDR_W-1:0] o_rd_word;
  logic                      o_push;
  logic    [  SP_LANE_W-1:0] o_push_rot;
  logic    [ SP_INDEX_W-1:0] o_push_index;
  clamp_e                    o_push_vclamp;
  sp_out_t                   o_out;

  vtnr_spatial_ctrl #(
      .MAX_W  (MAX_W),
      .SIZE_W (SIZE_W),
      .CREDITS(CREDITS)
  ) u_ctrl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_out_taken  (i_out_taken),
      .i_m_tready   (i_m_tready),
      .i_px_valid   (i_px_valid),
      .o_px_ready   (o_px_ready),
      .i_px_ctx     (i_px_ctx),
      .i_px_sof     (px_sof),
      .i_px_eol     (px_eol),
      .i_px_eof     (px_eof),
      .i_px_enable  (i_px_enable),
      .i_px_width   (i_px_width),
      .i_px_height  (i_px_height),
      .i_frame_sent (i_frame_sent),
      .o_bypass     (o_bypass),
      .o_bypass_hold(o_bypass_hold),
      .o_wr_valid   (o_wr_valid),
      .o_wr_lane    (o_wr_lane),
      .o_wr_word    (o_wr_word),
      .o_wr_index   (o_wr_index),
      .o_wr_flush   (o_wr_flush),
      .o_rd_en      (o_rd_en),
      .o_rd_word    (o_rd_word),
      .o_push       (o_push),
      .o_push_rot   (o_push_rot),
      .o_push_index (o_push_index),
      .o_push_vclamp(o_push_vclamp),
      .o_out        (o_out)
  );

  // ===========================================================================
  // Input stream position
  // ===========================================================================

  logic              stream_busy_r;
  logic [SIZE_W-1:0] stream_row_r;
  logic [SIZE_W-1:0] stream_col_r;
  logic [SIZE_W-1:0] stream_width_r;
  logic [SIZE_W-1:0] stream_height_r;
  logic              stream_enable_r;
  logic              transfer;
  logic              take;

  assign px_sof   = !stream_busy_r;
  assign px_eol   = stream_busy_r && (stream_col_r == stream_width_r - ONE);
  assign px_eof   = px_eol && (stream_row_r == stream_height_r - ONE);
  assign transfer = i_px_valid && o_px_ready;
  assign take     = transfer && !o_bypass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_busy_r   <= 1'b0;
      stream_row_r    <= '0;
      stream_col_r    <= '0;
      stream_width_r  <= '0;
      stream_height_r <= '0;
      stream_enable_r <= 1'b0;
    end else if (transfer) begin
      if (px_sof) begin
        stream_busy_r   <= 1'b1;
        stream_row_r    <= '0;
        stream_col_r    <= ONE;
        stream_width_r  <= i_px_width;
        stream_height_r <= i_px_height;
        stream_enable_r <= i_px_enable;
      end else if (px_eol) begin
        stream_col_r <= '0;
        stream_row_r <= stream_row_r + ONE;
        if (px_eof) begin
          stream_busy_r <= 1'b0;
        end
      end else begin
        stream_col_r <= stream_col_r + ONE;
      end
    end
  end

  // held inputs of the cycle before
  logic              held_r;
  logic [ CTX_W-1:0] held_ctx_r;
  logic              held_enable_r;
  logic [SIZE_W-1:0] held_width_r;
  logic [SIZE_W-1:0] held_height_r;

  always_ff @(posedge i_clk) begin
    held_r        <= i_rst_n && i_px_valid && !o_px_ready;
    held_ctx_r    <= i_px_ctx;
    held_enable_r <= i_px_enable;
    held_width_r  <= i_px_width;
    held_height_r <= i_px_height;
  end

  // ===========================================================================
  // Frames taken by the filter
  // ===========================================================================

  frame_rec_t [FRAME_SLOTS-1:0] frame_r;
  logic       [     SLOT_W-1:0] frame_head_r;
  tag_t                         line_r;  // line number of the line being written
  logic       [     SLOT_W-1:0] unsent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_head_r <= '0;
      line_r       <= '0;
    end else if (take) begin
      if (px_sof) begin
        frame_r[frame_head_r] <= '{
            base: line_r,
            width: i_px_width,
            height: i_px_height,
            ctx: i_px_ctx
        };
        frame_head_r <= frame_head_r + 1'b1;
      end else if (px_eol) begin
        line_r <= line_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Store contents, as line numbers
  // ===========================================================================

  tag_t [SP_STORE_LINES-1:0][WORDS-1:0] store_r;
  tag_t [SP_STORE_LINES-1:0]            read_r;
  logic [   WORD_ADDR_W-1:0]            read_word_r;
  logic [        SIZE_W-1:0]            take_col;

  assign take_col = px_sof ? '0 : stream_col_r;

  always_ff @(posedge i_clk) begin
    if (o_wr_flush) begin
      store_r[o_wr_lane][o_wr_word] <= line_r;
    end
    if (o_rd_en) begin
      for (int unsigned lane = 0; lane < SP_STORE_LINES; lane++) begin
        read_r[lane] <= store_r[lane][o_rd_word];
      end
      read_word_r <= o_rd_word;
    end
  end

  // ===========================================================================
  // Consumer order
  // ===========================================================================

  logic       [SLOT_W-1:0] cons_slot_r;
  logic       [SIZE_W-1:0] cons_y_r;
  logic       [SIZE_W-1:0] cons_c_r;
  frame_rec_t              cons_frame;
  clamp_e                  cons_vclamp;
  logic                    column_match;
  logic                    push_position;
  logic                    step_known;

  assign cons_frame  = frame_r[cons_slot_r];
  assign cons_vclamp = edge_clamp(DIM_W'(cons_y_r), DIM_W'(cons_frame.height));
  assign step_known  = (cons_slot_r != frame_head_r);

  // every tap a column feeds to the window holds its own row
  always_comb begin
    column_match = (o_push_vclamp == cons_vclamp) && (read_word_r == WORD_ADDR_W'(cons_c_r >> 2))
                 && (o_push_index == cons_c_r[SP_INDEX_W-1:0]);
    for (int unsigned i = 0; i < SP_TAPS; i++) begin
      int unsigned k;
      k = clamp_source(cons_vclamp, i);
      if (k < SP_STORE_LINES) begin
        if (read_r[SP_LANE_W'(o_push_rot+SP_LANE_W'(k))] !=
            tag_t'(cons_frame.base + tag_t'(cons_y_r) + tag_t'(k) - tag_t'(2))) begin
          column_match = 1'b0;
        end
      end
    end
  end

  // the arriving pixel is the next row's, and a column with none lies below the frame
  assign real_take = take && stream_busy_r && (stream_row_r >= TWO);
  assign push_position = real_take ? (cons_slot_r == frame_head_r - 1'b1) &&
                                     (stream_row_r == cons_y_r + TWO) && (stream_col_r == cons_c_r)
                                   : (cons_y_r + TWO >= cons_frame.height);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cons_slot_r <= '0;
      cons_y_r    <= '0;
      cons_c_r    <= '0;
    end else if (o_push) begin
      if (cons_c_r != cons_frame.width - ONE) begin
        cons_c_r <= cons_c_r + ONE;
      end else begin
        cons_c_r <= '0;
        if (cons_y_r != cons_frame.height - ONE) begin
          cons_y_r <= cons_y_r + ONE;
        end else begin
          cons_y_r    <= '0;
          cons_slot_r <= cons_slot_r + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Window contents and output order
  // ===========================================================================

  column_tag_t [SP_TAPS-1:0] window_r;
  column_tag_t [SP_TAPS-1:0] window_now;
  logic        [ SLOT_W-1:0] out_slot_r;
  logic        [ SIZE_W-1:0] out_x_r;
  logic        [ SIZE_W-1:0] out_y_r;
  frame_rec_t                out_frame;
  logic                      window_match;
  logic                      flags_match;
  logic                      out_known;

  always_comb begin
    window_now = window_r;
    if (o_push) begin
      for (int unsigned i = 0; i < SP_TAPS - 1; i++) begin
        window_now[i] = window_r[i+1];
      end
      window_now[SP_TAPS-1] = '{line: tag_t'(cons_frame.base + tag_t'(cons_y_r)), col: cons_c_r};
    end
  end

  logic [2:0] pushes_r;

  always_ff @(posedge i_clk) begin
    window_r <= window_now;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushes_r <= '0;
    end else if (o_push && pushes_r != 3'd5) begin
      pushes_r <= pushes_r + 1'b1;
    end
  end

  assign out_frame = frame_r[out_slot_r];
  assign out_known = (out_slot_r != frame_head_r);

  // the window taps of every output are the clamped columns of its own row
  always_comb begin
    window_match = 1'b1;
    for (int unsigned i = 0; i < SP_TAPS; i++) begin
      logic signed [SIZE_W+1:0] col;
      column_tag_t              expected;
      col = $signed({2'b00, out_x_r}) + (SIZE_W + 2)'(i) - (SIZE_W + 2)'(2);
      if (col < 0) begin
        col = '0;
      end else if (col > $signed({2'b00, out_frame.width - ONE})) begin
        col = $signed({2'b00, out_frame.width - ONE});
      end
      expected = '{line: tag_t'(out_frame.base + tag_t'(out_y_r)), col: SIZE_W'(col)};
      if (window_now[clamp_source(o_out.hclamp, i)] != expected) begin
        window_match = 1'b0;
      end
    end
  end

  assign flags_match = (o_out.ctx == out_frame.ctx)
                     && (o_out.sof == (out_x_r == '0 && out_y_r == '0))
                     && (o_out.eol == (out_x_r == out_frame.width - ONE))
                     && (o_out.eof == (out_x_r == out_frame.width - ONE
                                       && out_y_r == out_frame.height - ONE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_slot_r <= '0;
      out_x_r    <= '0;
      out_y_r    <= '0;
    end else if (o_out.valid) begin
      if (out_x_r != out_frame.width - ONE) begin
        out_x_r <= out_x_r + ONE;
      end else begin
        out_x_r <= '0;
        if (out_y_r != out_frame.height - ONE) begin
          out_y_r <= out_y_r + ONE;
        end else begin
          out_y_r    <= '0;
          out_slot_r <= out_slot_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unsent_r <= '0;
    end else begin
      unsent_r <= unsent_r + SLOT_W'(o_out.valid && o_out.eof) - SLOT_W'(i_frame_sent);
    end
  end

  // ===========================================================================
  // Output credits
  // ===========================================================================

  localparam int unsigned UNTAKEN_W = $clog2(CREDITS + 2);

  // outputs issued and not yet taken at the port
  logic [UNTAKEN_W-1:0] untaken_r;
  logic                 advance;

  assign advance = u_ctrl.advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      untaken_r <= '0;
    end else begin
      untaken_r <= untaken_r + UNTAKEN_W'(o_out.valid) - UNTAKEN_W'(i_out_taken);
    end
  end

  // ===========================================================================
  // Completion bound
  // ===========================================================================

  // From the take of a frame's last pixel, its last output is issued by the
  // (2W + 2)-th cycle of advance, whatever the next frame does.
  logic               ending_r;
  logic [COUNT_W-1:0] ending_cycles_r;
  logic [COUNT_W-1:0] ending_limit_r;
  logic               ending_bound;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ending_r        <= 1'b0;
      ending_cycles_r <= '0;
      ending_limit_r  <= '0;
    end else if (take && px_eof) begin
      ending_r        <= 1'b1;
      ending_cycles_r <= '0;
      ending_limit_r  <= (COUNT_W'(stream_width_r) << 1) + COUNT_W'(2);
    end else if (ending_r) begin
      if (o_out.valid && o_out.eof) begin
        ending_r <= 1'b0;
      end
      if (advance) begin
        ending_cycles_r <= ending_cycles_r + 1'b1;
      end
    end
  end

  assign ending_bound = !ending_r || ((ending_cycles_r < ending_limit_r) &&
                                      ((ending_cycles_r + 1'b1 != ending_limit_r) || !advance ||
                                       (o_out.valid && o_out.eof)));

  // ===========================================================================
  // Overtaking
  // ===========================================================================

  // A pixel of lines 0 and 1 taken while the frame before is completed lies
  // at or behind the column the completion reads in the matching line.
  logic completing;
  logic overtake_free;

  assign completing = step_known && (cons_y_r + TWO >= cons_frame.height);
  assign overtake_free = !(take && completing) ||
                         ((px_sof ? '0 : stream_row_r) < cons_y_r + TWO - cons_frame.height) ||
                         ((px_sof ? '0 : stream_row_r) == cons_y_r + TWO - cons_frame.height &&
                          take_col <= cons_c_r && o_push);


  // ===========================================================================
  // Induction helpers
  // ===========================================================================

  logic       [SLOT_W-1:0] writer_slot;
  frame_rec_t              writer_frame;
  logic       [SLOT_W-1:0] live;
  logic       [       1:0] frames_seen_r;
  logic       [SLOT_W-1:0] prev_slot;
  frame_rec_t              prev_frame;
  logic       [SIZE_W-1:0] prev_y;
  logic                    prev_known;
  tag_t                    prev_line;
  logic       [SIZE_W-1:0] complete_row;
  logic                    h_writer;
  logic                    h_consumer;
  logic                    h_owed;
  logic                    h_window;
  logic                    h_store;
  logic                    h_read;
  logic                    h_ending;

  assign writer_slot  = frame_head_r - 1'b1;
  assign writer_frame = frame_r[writer_slot];
  assign live         = frame_head_r - out_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_seen_r <= '0;
    end else if (take && px_sof && frames_seen_r != 2'd3) begin
      frames_seen_r <= frames_seen_r + 1'b1;
    end
  end

  // the consumer line before the current one
  always_comb begin
    if (cons_y_r != '0) begin
      prev_slot  = cons_slot_r;
      prev_frame = cons_frame;
      prev_y     = cons_y_r - ONE;
      prev_known = 1'b1;
    end else begin
      prev_slot  = cons_slot_r - 1'b1;
      prev_frame = frame_r[prev_slot];
      prev_y     = prev_frame.height - ONE;
      prev_known = (frames_seen_r > 2'(cons_slot_r == frame_head_r ? 0 : 1));
    end
    prev_line = tag_t'(prev_frame.base + tag_t'(prev_y));
  end

  assign complete_row = cons_y_r + TWO - cons_frame.height;

  // writer against the stream
  always_comb begin
    h_writer = (u_ctrl.wr_busy_r == (stream_busy_r && !u_ctrl.bypass_r))
             && (u_ctrl.wr_lane_r == line_r[1:0]) && (live <= 2'd2) && (unsent_r <= 2'd2)
             && ({1'b0, u_ctrl.frames_r} == {1'b0, live} + {1'b0, unsent_r})
             && (u_ctrl.frames_r <= 2'd2);
    if (u_ctrl.bypass_r) begin
      h_writer = h_writer && (live == '0) && (unsent_r == '0) && (!stream_busy_r || !stream_enable_r)
               && (u_ctrl.cons_state_r == 2'd0) && (u_ctrl.owed_r == '0);
    end else if (stream_busy_r) begin
      h_writer = h_writer && stream_enable_r;
    end
    if (u_ctrl.wr_busy_r) begin
      h_writer = h_writer && (u_ctrl.wr_row_r == stream_row_r) && (u_ctrl.wr_col_r == stream_col_r)
               && (u_ctrl.wr_width_r == stream_width_r) && (u_ctrl.wr_height_r == stream_height_r)
               && (writer_frame.width == stream_width_r) && (writer_frame.height == stream_height_r)
               && (u_ctrl.wr_ctx_r == writer_frame.ctx) && (live != '0)
               && (line_r == tag_t'(writer_frame.base + tag_t'(stream_row_r)))
               && (u_ctrl.wr_base_r == writer_frame.base[1:0]) && (stream_col_r < stream_width_r)
               && (stream_row_r < stream_height_r);
    end
    h_writer = h_writer && (frames_seen_r >= 2'(frame_head_r - out_slot_r))
             && (frames_seen_r >= 2'(frame_head_r - cons_slot_r))
             && (2'(frame_head_r - cons_slot_r) <= 2'd2) && (2'(cons_slot_r - out_slot_r) <= 2'd1);
    if (u_ctrl.frames_r != '0) begin
      h_writer = h_writer && (u_ctrl.wr_width_r == writer_frame.width)
               && (u_ctrl.wr_height_r == writer_frame.height) && (frames_seen_r != '0);
      if (!u_ctrl.wr_busy_r) begin
        h_writer = h_writer && (line_r == tag_t'(writer_frame.base + tag_t'(writer_frame.height)));
      end
    end
    if (live == 2'd2) begin
      h_writer = h_writer && (writer_frame.base == tag_t'(frame_r[out_slot_r].base
               + tag_t'(frame_r[out_slot_r].height)))
               && (writer_frame.width == frame_r[out_slot_r].width);
    end
    for (int unsigned slot = 0; slot < FRAME_SLOTS; slot++) begin
      if (SLOT_W'(slot - 32'(out_slot_r)) < live || (frames_seen_r != '0 && SLOT_W'(slot) == writer_slot)) begin
        h_writer = h_writer && frame_r[slot].width >= SIZE_W'(MIN_W)
                 && frame_r[slot].width <= SIZE_W'(MAX_W) && frame_r[slot].height >= SIZE_W'(MIN_H)
                 && frame_r[slot].height <= SIZE_W'(MAX_H);
      end
    end
  end

  // consumer against the stream
  always_comb begin
    h_consumer = !step_known || ((cons_y_r < cons_frame.height) && (cons_c_r < cons_frame.width));
    h_consumer = h_consumer && (!out_known || ((out_y_r < out_frame.height)
               && (out_x_r < out_frame.width)));
    case (u_ctrl.cons_state_r)
      2'd1: begin
        h_consumer = h_consumer && step_known && (cons_slot_r == writer_slot) && u_ctrl.wr_busy_r
                   && (cons_y_r + TWO < cons_frame.height)
                   && (((stream_row_r == cons_y_r + TWO) && (stream_col_r == cons_c_r))
                       || (cons_y_r == '0 && cons_c_r == '0 && stream_row_r == ONE
                           && stream_col_r >= SIZE_W'(SP_WORD_PIXELS)));
      end
      2'd2: begin
        h_consumer = h_consumer && step_known && (cons_y_r + TWO >= cons_frame.height)
                   && (cons_y_r < cons_frame.height)
                   && ((cons_slot_r == writer_slot && !u_ctrl.wr_busy_r)
                       || (cons_slot_r == writer_slot - 1'b1 && u_ctrl.wr_busy_r
                           && (stream_row_r < complete_row
                               || (stream_row_r == complete_row && stream_col_r <= cons_c_r))));
      end
      2'd0: begin
        h_consumer = h_consumer && (cons_y_r == '0) && (cons_c_r == '0) && (u_ctrl.cons_c_r == '0)
                   && ((cons_slot_r == frame_head_r && !u_ctrl.wr_busy_r)
                       || (cons_slot_r == writer_slot && u_ctrl.wr_busy_r
                           && (stream_row_r == '0 || (stream_row_r == ONE
                               && stream_col_r <= SIZE_W'(SP_WORD_PIXELS)))));
      end
      default: h_consumer = 1'b0;
    endcase
    if (u_ctrl.cons_state_r != 2'd0) begin
      h_consumer = h_consumer && (u_ctrl.cons_y_r == cons_y_r) && (u_ctrl.cons_c_r == cons_c_r)
                 && (u_ctrl.cons_width_r == cons_frame.width)
                 && (u_ctrl.cons_height_r == cons_frame.height)
                 && (u_ctrl.cons_ctx_r == cons_frame.ctx)
                 && (u_ctrl.cons_rot_r == 2'(cons_frame.base + tag_t'(cons_y_r) + tag_t'(2)))
                 && (read_word_r == WORD_ADDR_W'(cons_c_r >> 2)) && (cons_c_r < cons_frame.width);
    end
  end

  // owed pixels against the output order
  always_comb begin
    h_owed = (u_ctrl.owed_r <= 2'd2) && (u_ctrl.owed_r != 2'd2 || cons_c_r == '0)
           && (u_ctrl.owed_r == '0 || cons_c_r <= ONE);
    if (u_ctrl.owed_r != '0) begin
      h_owed = h_owed && prev_known && (out_slot_r == prev_slot) && (out_y_r == prev_y)
             && (out_x_r == prev_frame.width - SIZE_W'(u_ctrl.owed_r))
             && (u_ctrl.owed_ctx_r == prev_frame.ctx)
             && (u_ctrl.owed_last_r == (prev_y == prev_frame.height - ONE));
    end else begin
      h_owed = h_owed && (out_slot_r == cons_slot_r) && (out_y_r == cons_y_r)
             && (out_x_r == ((cons_c_r >= TWO) ? cons_c_r - TWO : '0));
    end
  end

  // the last five pushes
  always_comb begin
    h_window = (pushes_r <= 3'd5);
    if (u_ctrl.owed_r != '0 || (step_known && cons_y_r != '0) || (prev_known && cons_y_r == '0)) begin
      h_window = h_window && (pushes_r == 3'd5);
    end
    if (step_known && cons_c_r < SIZE_W'(5)) begin
      h_window = h_window && (pushes_r >= 3'(cons_c_r));
    end else if (step_known) begin
      h_window = h_window && (pushes_r == 3'd5);
    end
    for (int unsigned j = 0; j < SP_TAPS; j++) begin
      logic signed [SIZE_W+1:0] col;
      column_tag_t              expected;
      logic                     known;
      col = $signed({2'b00, cons_c_r}) - (SIZE_W + 2)'(j) - (SIZE_W + 2)'(1);
      if (col >= 0) begin
        expected = '{line: tag_t'(cons_frame.base + tag_t'(cons_y_r)), col: SIZE_W'(col)};
        known    = step_known;
      end else begin
        expected = '{line: prev_line, col: SIZE_W'(col + $signed({2'b00, prev_frame.width}))};
        known    = prev_known;
      end
      if (known && pushes_r > 3'(j) && window_r[SP_TAPS-1-j] != expected) begin
        h_window = 1'b0;
      end
    end
  end

  // store words against the lines written
  always_comb begin
    h_store = 1'b1;
    for (int unsigned lane = 0; lane < SP_STORE_LINES; lane++) begin
      for (int unsigned word = 0; word < WORDS; word++) begin
        tag_t age;
        tag_t held;
        age  = tag_t'(2'(line_r[1:0] - 2'(lane)));
        held = line_r - age;
        if (age == '0 && !(word == 0 && u_ctrl.wr_busy_r && stream_col_r >= SIZE_W'(SP_WORD_PIXELS))) begin
          held = line_r - tag_t'(4);
        end
        if (step_known && tag_t'(held - cons_frame.base) <= tag_t'(line_r - cons_frame.base)
            && tag_t'(line_r - cons_frame.base) <= tag_t'(12) && store_r[lane][word] != held) begin
          h_store = 1'b0;
        end
      end
    end
  end

  // the word held at the store output
  always_comb begin
    h_read = 1'b1;
    if (u_ctrl.cons_state_r != 2'd0) begin
      for (int unsigned k = 0; k < SP_STORE_LINES; k++) begin
        logic signed [SIZE_W+1:0] row;
        row = $signed({2'b00, cons_y_r}) + (SIZE_W + 2)'(k) - (SIZE_W + 2)'(2);
        if (row >= 0 && row < $signed(
                {2'b00, cons_frame.height}
            ) && read_r[2'(u_ctrl.cons_rot_r+2'(k))] != tag_t'(cons_frame.base + tag_t'(row))) begin
          h_read = 1'b0;
        end
      end
    end
  end

  // completion progress against the bound
  always_comb begin
    h_ending = (ending_r == (live != '0 && (out_slot_r != writer_slot || !u_ctrl.wr_busy_r)));
    if (ending_r) begin
      h_ending = h_ending
               && (ending_limit_r == (COUNT_W'(frame_r[out_slot_r].width) << 1) + COUNT_W'(2));
      if (cons_slot_r == out_slot_r && u_ctrl.cons_state_r == 2'd2) begin
        h_ending = h_ending && (ending_cycles_r == COUNT_W'(complete_row) *
                   COUNT_W'(cons_frame.width) + COUNT_W'(cons_c_r));
      end else begin
        h_ending = h_ending && (u_ctrl.owed_r != '0) && (ending_cycles_r ==
                   (COUNT_W'(frame_r[out_slot_r].width) << 1) + COUNT_W'(2'd2 - u_ctrl.owed_r));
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

  // input contracts
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_px_valid && stream_busy_r) begin
      assume (i_px_enable == stream_enable_r);
      assume (i_px_width == stream_width_r);
      assume (i_px_height == stream_height_r);
    end
    if (i_px_valid && !stream_busy_r) begin
      assume (i_px_width >= SIZE_W'(MIN_W) && i_px_width <= SIZE_W'(MAX_W));
      assume (i_px_height >= SIZE_W'(MIN_H) && i_px_height <= SIZE_W'(MAX_H));
    end
    if (started_r && held_r) begin
      assume (i_px_valid);
      assume (i_px_ctx == held_ctx_r);
      assume (i_px_enable == held_enable_r);
      assume (i_px_width == held_width_r);
      assume (i_px_height == held_height_r);
    end
    if (i_frame_sent) begin
      assume (unsent_r != '0);
    end
    if (i_out_taken) begin
      assume (untaken_r != '0);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      if (o_push) begin
        f_push_known : assert (step_known);
        f_column_rows : assert (column_match);
        f_push_position : assert (push_position);
      end
      if (o_out.valid) begin
        f_out_known : assert (out_known);
        f_window_columns : assert (window_match);
        f_out_order : assert (flags_match);
        f_out_advance : assert (advance);
      end
      if (take) begin
        f_write_column :
        assert (o_wr_word == WORD_ADDR_W'(take_col >> 2) && o_wr_index == take_col[1:0] &&
                o_wr_flush == (take_col[1:0] == 2'd3 || px_eol));
      end
      if (o_push) begin
        f_push_advance : assert (advance);
      end
      if (!advance) begin
        f_credit_stall : assert (!o_px_ready || o_bypass);
      end
      f_credit_bound : assert (untaken_r <= UNTAKEN_W'(CREDITS));
      h_credit_count : assert (u_ctrl.pending_r == untaken_r);
      h_read_address :
      assert (u_ctrl.rd_word_r == ((u_ctrl.cons_state_r == 2'd0 ||
              u_ctrl.cons_c_r == u_ctrl.cons_width_r - ONE) ? '0 :
              WORD_ADDR_W'((u_ctrl.cons_c_r >> 2) + ONE)));
      if (real_take) begin
        f_real_push : assert (o_push);
      end
      if (take && px_eof) begin
        f_one_ending : assert (!ending_r);
      end
      f_no_overtake : assert (overtake_free);
      h_writer_state : assert (h_writer);
      h_consumer_state : assert (h_consumer);
      h_owed_state : assert (h_owed);
      h_window_state : assert (h_window);
      h_store_state : assert (h_store);
      h_read_state : assert (h_read);
      h_ending_state : assert (h_ending);
      f_complete_bound : assert (ending_bound);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      c_overlap : cover (take && completing && stream_row_r == ONE);
      c_frame_end : cover (o_out.valid && o_out.eof);
      c_tail_on_next : cover (real_take && o_out.valid && o_out.eof);
      c_ahead_tail : cover (o_out.valid && o_out.hclamp == CLAMP_AHEAD2_HIGH0);
      c_credit_stall : cover (i_px_valid && stream_busy_r && !o_bypass && !advance);
    end
  end
`endif

endmodule
