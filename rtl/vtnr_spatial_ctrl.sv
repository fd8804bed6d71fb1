// =============================================================================
// vtnr_spatial_ctrl.sv : spatial filter line and frame sequencing
// =============================================================================

module vtnr_spatial_ctrl
  import vtnr_pkg::*;
  import vtnr_spatial_pkg::*;
#(
    parameter  int unsigned MAX_W       = MAX_WIDTH,
    parameter  int unsigned SIZE_W      = DIM_W,
    parameter  int unsigned CREDITS     = SP_QUEUE_DEPTH,
    localparam int unsigned CREDIT_W    = $clog2(CREDITS + 1),
    localparam int unsigned WORDS       = MAX_W / SP_WORD_PIXELS,
    localparam int unsigned WORD_ADDR_W = $clog2(WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // a filtered pixel is taken at the output port
    input logic i_out_taken,
    input logic i_m_tready,

    // raster stream and the settings of the presented pixel's frame
    input  logic              i_px_valid,
    output logic              o_px_ready,
    input  logic [ CTX_W-1:0] i_px_ctx,
    input  logic              i_px_sof,
    input  logic              i_px_eol,
    input  logic              i_px_eof,
    input  logic              i_px_enable,
    input  logic [SIZE_W-1:0] i_px_width,
    input  logic [SIZE_W-1:0] i_px_height,

    // the last pixel of a filtered frame is taken at the output
    input logic i_frame_sent,

    output logic o_bypass,
    output logic o_bypass_hold,

    // line store writes and reads
    output logic                   o_wr_valid,
    output logic [  SP_LANE_W-1:0] o_wr_lane,
    output logic [WORD_ADDR_W-1:0] o_wr_word,
    output logic [ SP_INDEX_W-1:0] o_wr_index,
    output logic                   o_wr_flush,
    output logic                   o_rd_en,
    output logic [WORD_ADDR_W-1:0] o_rd_word,

    // one column into the window, and the output pixel of the cycle
    output logic                     o_push,
    output logic    [ SP_LANE_W-1:0] o_push_rot,
    output logic    [SP_INDEX_W-1:0] o_push_index,
    output clamp_e                   o_push_vclamp,
    output sp_out_t                  o_out
);

  // ===========================================================================
  // Types and signals
  // ===========================================================================

  typedef enum logic [1:0] {
    CONS_WAIT     = 2'd0,  // no line to read until the next frame's line 1 is stored
    CONS_INPUT    = 2'd1,  // each arriving pixel of line 2 on is one column
    CONS_COMPLETE = 2'd2   // last two output lines of a frame, one column a cycle
  } cons_state_e;

  localparam logic [SIZE_W-1:0] ONE = SIZE_W'(1);
  localparam logic [SIZE_W-1:0] TWO = SIZE_W'(2);
  localparam logic [SIZE_W-1:0] FIRST_WORD_END = SIZE_W'(SP_WORD_PIXELS);
  localparam logic [1:0] OWED_LINE_END = 2'd2;
  localparam logic [1:0] FRAMES_MAX = 2'd2;

  // writer, the frame at the input
  logic                          wr_busy_r;
  logic        [      CTX_W-1:0] wr_ctx_r;
  logic        [     SIZE_W-1:0] wr_width_r;
  logic        [     SIZE_W-1:0] wr_height_r;
  logic        [     SIZE_W-1:0] wr_row_r;
  logic        [     SIZE_W-1:0] wr_col_r;
  logic        [  SP_LANE_W-1:0] wr_lane_r;
  logic        [  SP_LANE_W-1:0] wr_base_r;

  // consumer, the frame whose output lines are formed
  cons_state_e                   cons_state_r;
  logic        [      CTX_W-1:0] cons_ctx_r;
  logic        [     SIZE_W-1:0] cons_width_r;
  logic        [     SIZE_W-1:0] cons_height_r;
  logic        [     SIZE_W-1:0] cons_y_r;
  logic        [     SIZE_W-1:0] cons_c_r;
  logic        [  SP_LANE_W-1:0] cons_rot_r;

  // last two pixels of the line before
  logic        [            1:0] owed_r;
  logic        [      CTX_W-1:0] owed_ctx_r;
  logic                          owed_last_r;

  logic        [            1:0] frames_r;
  logic                          bypass_r;

  // outputs issued and not yet taken at the port
  logic        [   CREDIT_W-1:0] pending_r;
  logic                          advance;

  logic                          stop_sof;
  logic                          sof_ok;
  logic                          filter_ready;
  logic                          take;
  logic        [     SIZE_W-1:0] take_col;
  logic                          take_col_last;
  logic                          next_frame_ready;

  logic                          real_step;
  logic                          complete_step;
  logic                          cons_step;
  logic                          tail_out;
  logic                          cons_col_last;
  logic                          cons_row_last;
  logic        [     SIZE_W-1:0] out_x;
  clamp_e                        owed_clamp;

  logic        [WORD_ADDR_W-1:0] rd_word_r;
  logic        [WORD_ADDR_W-1:0] rd_word_nxt;

  // ===========================================================================
  // Output credits
  // ===========================================================================

  // Every output is issued against a place in the output queue, so the
  // datapath never stops and output TREADY reaches only the queue head and
  // this counter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else if (o_out.valid && !i_out_taken) begin
      pending_r <= pending_r + 1'b1;
    end else if (!o_out.valid && i_out_taken) begin
      pending_r <= pending_r - 1'b1;
    end
  end

  assign advance = (pending_r < CREDIT_W'(CREDITS));

  // ===========================================================================
  // Admission
  // ===========================================================================

  // A frame of another width or enable waits until every earlier pixel has
  // been sent. A frame of the same width enters behind the completion.
  assign stop_sof = i_px_sof && i_px_enable;
  assign sof_ok = !wr_busy_r && i_px_enable &&
                  ((frames_r == '0) || ((frames_r != FRAMES_MAX) && (i_px_width == wr_width_r)));

  // Lines 0 and 1 of a frame overwrite lanes that the completion of the
  // frame before still reads, and need no check. The completion starts in the
  // cycle after the last pixel is taken and steps in every cycle with
  // advance, the only cycles in which a pixel is taken, so no pixel passes it.
  always_comb begin
    filter_ready = 1'b0;
    if (i_px_sof) begin
      filter_ready = sof_ok;
    end else if (wr_busy_r) begin
      if (wr_row_r < TWO) begin
        filter_ready = 1'b1;
      end else begin
        filter_ready = (cons_state_r == CONS_INPUT);
      end
    end
  end

  always_comb begin
    if (bypass_r) begin
      o_px_ready = i_rst_n && i_m_tready && !stop_sof;
    end else begin
      o_px_ready = i_rst_n && advance && filter_ready;
    end
  end

  assign take = i_px_valid && o_px_ready && !bypass_r;
  assign take_col = i_px_sof ? '0 : wr_col_r;
  assign take_col_last = !i_px_sof && (wr_col_r == wr_width_r - ONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_r <= 1'b1;
    end else if (bypass_r) begin
      if (i_px_valid && stop_sof) begin
        bypass_r <= 1'b0;
      end
    end else if (i_px_valid && i_px_sof && !i_px_enable && !wr_busy_r && (frames_r == '0)) begin
      bypass_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_r <= '0;
    end else if (take && i_px_sof && !i_frame_sent) begin
      frames_r <= frames_r + 1'b1;
    end else if (i_frame_sent && !(take && i_px_sof)) begin
      frames_r <= frames_r - 1'b1;
    end
  end

  assign o_bypass      = bypass_r;
  assign o_bypass_hold = stop_sof;

  // ===========================================================================
  // Writer
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_busy_r   <= 1'b0;
      wr_ctx_r    <= '0;
      wr_width_r  <= '0;
      wr_height_r <= '0;
      wr_row_r    <= '0;
      wr_col_r    <= '0;
      wr_lane_r   <= '0;
      wr_base_r   <= '0;
    end else if (take) begin
      if (i_px_sof) begin
        wr_busy_r   <= 1'b1;
        wr_ctx_r    <= i_px_ctx;
        wr_width_r  <= i_px_width;
        wr_height_r <= i_px_height;
        wr_row_r    <= '0;
        wr_col_r    <= ONE;
        wr_base_r   <= wr_lane_r;
      end else if (take_col_last) begin
        wr_col_r  <= '0;
        wr_row_r  <= wr_row_r + ONE;
        wr_lane_r <= wr_lane_r + 1'b1;
        if (wr_row_r == wr_height_r - ONE) begin
          wr_busy_r <= 1'b0;
        end
      end else begin
        wr_col_r <= wr_col_r + ONE;
      end
    end
  end

  // a word is written once its last column or the line's last pixel is in
  assign o_wr_valid = take;
  assign o_wr_lane = wr_lane_r;
  assign o_wr_word = WORD_ADDR_W'(take_col >> SP_INDEX_W);
  assign o_wr_index = take_col[SP_INDEX_W-1:0];
  assign o_wr_flush = take && ((take_col[SP_INDEX_W-1:0] == '1) || take_col_last);

  // ===========================================================================
  // Consumer
  // ===========================================================================

  // The first line of a frame is read once its line 1 holds the first word,
  // which was written in an earlier cycle.
  assign next_frame_ready = wr_busy_r && (wr_row_r == ONE) && (wr_col_r >= FIRST_WORD_END);

  assign real_step = take && !i_px_sof && (wr_row_r >= TWO);
  assign complete_step = advance && !bypass_r && (cons_state_r == CONS_COMPLETE);
  assign cons_step = real_step || complete_step;
  assign tail_out = advance && !bypass_r && (owed_r != '0) && !cons_step;
  assign cons_col_last = (cons_c_r == cons_width_r - ONE);
  assign cons_row_last = (cons_y_r == cons_height_r - ONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cons_state_r  <= CONS_WAIT;
      cons_ctx_r    <= '0;
      cons_width_r  <= '0;
      cons_height_r <= '0;
      cons_y_r      <= '0;
      cons_c_r      <= '0;
      cons_rot_r    <= '0;
    end else begin
      case (cons_state_r)
        CONS_WAIT: begin
          if (next_frame_ready) begin
            cons_state_r  <= CONS_INPUT;
            cons_ctx_r    <= wr_ctx_r;
            cons_width_r  <= wr_width_r;
            cons_height_r <= wr_height_r;
            cons_y_r      <= '0;
            cons_c_r      <= '0;
            cons_rot_r    <= wr_base_r + SP_LANE_W'(2);
          end
        end
        default: begin
          if (cons_step) begin
            if (!cons_col_last) begin
              cons_c_r <= cons_c_r + ONE;
            end else begin
              cons_c_r   <= '0;
              cons_rot_r <= cons_rot_r + 1'b1;
              if (cons_state_r == CONS_INPUT) begin
                cons_y_r <= cons_y_r + ONE;
                if (cons_y_r + TWO == cons_height_r - ONE) begin
                  cons_state_r <= CONS_COMPLETE;
                end
              end else if (!cons_row_last) begin
                cons_y_r <= cons_y_r + ONE;
              end else if (next_frame_ready) begin
                cons_state_r  <= CONS_INPUT;
                cons_ctx_r    <= wr_ctx_r;
                cons_width_r  <= wr_width_r;
                cons_height_r <= wr_height_r;
                cons_y_r      <= '0;
                cons_rot_r    <= wr_base_r + SP_LANE_W'(2);
              end else begin
                cons_state_r <= CONS_WAIT;
              end
            end
          end
        end
      endcase
    end
  end

  // The read of a word is issued by the step that uses the word before, so
  // the store output holds the word for as long as the consumer is on it.
  always_comb begin
    o_rd_en = 1'b0;
    if (cons_state_r == CONS_WAIT) begin
      o_rd_en = next_frame_ready;
    end else if (cons_step) begin
      if (cons_col_last) begin
        o_rd_en = !(cons_state_r == CONS_COMPLETE && cons_row_last) || next_frame_ready;
      end else if (cons_c_r[SP_INDEX_W-1:0] == '1) begin
        o_rd_en = 1'b1;
      end
    end
  end

  // The read address is kept ready in a register for the consumer's next
  // column, because it drives the address pins of every store macro and must
  // not wait for the take of the arriving pixel.
  function automatic logic [WORD_ADDR_W-1:0] read_word(input logic [SIZE_W-1:0] col,
                                                       input logic [SIZE_W-1:0] width);
    return (col == width - ONE) ? '0 : WORD_ADDR_W'((col >> SP_INDEX_W) + ONE);
  endfunction

  always_comb begin
    rd_word_nxt = rd_word_r;
    if (cons_state_r == CONS_WAIT) begin
      if (next_frame_ready) begin
        rd_word_nxt = read_word('0, wr_width_r);
      end
    end else if (cons_step) begin
      if (!cons_col_last) begin
        rd_word_nxt = read_word(cons_c_r + ONE, cons_width_r);
      end else if (cons_state_r != CONS_COMPLETE || !cons_row_last) begin
        rd_word_nxt = read_word('0, cons_width_r);
      end else if (next_frame_ready) begin
        rd_word_nxt = read_word('0, wr_width_r);
      end else begin
        rd_word_nxt = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_word_r <= '0;
    end else begin
      rd_word_r <= rd_word_nxt;
    end
  end

  assign o_rd_word = rd_word_r;

  // ===========================================================================
  // Owed pixels
  // ===========================================================================

  // The last two outputs of a line need no column of the next line. Each is
  // served by the next column pushed or, in a cycle without one, from the
  // window as it stands, so a frame's last pixel never waits for the next
  // frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r      <= '0;
      owed_ctx_r  <= '0;
      owed_last_r <= 1'b0;
    end else if (cons_step && cons_col_last) begin
      owed_r      <= OWED_LINE_END;
      owed_ctx_r  <= cons_ctx_r;
      owed_last_r <= cons_row_last;
    end else if ((cons_step || tail_out) && (owed_r != '0)) begin
      owed_r <= owed_r - 1'b1;
    end
  end

  // The window has taken cons_c_r columns of the next line, one more if this
  // cycle pushes, so the clamp moves the centre right by the columns missing.
  always_comb begin
    owed_clamp = CLAMP_HIGH0;
    case ({
      owed_r == OWED_LINE_END, cons_step, cons_c_r[0]
    })
      3'b110:  owed_clamp = CLAMP_HIGH1;
      3'b100:  owed_clamp = CLAMP_AHEAD1_HIGH1;
      3'b011:  owed_clamp = CLAMP_HIGH0;
      3'b010:  owed_clamp = CLAMP_AHEAD1_HIGH0;
      3'b001:  owed_clamp = CLAMP_AHEAD1_HIGH0;
      3'b000:  owed_clamp = CLAMP_AHEAD2_HIGH0;
      default: owed_clamp = CLAMP_HIGH0;
    endcase
  end

  // ===========================================================================
  // Push and output
  // ===========================================================================

  assign o_push        = cons_step;
  assign o_push_rot    = cons_rot_r;
  assign o_push_index  = cons_c_r[SP_INDEX_W-1:0];
  assign o_push_vclamp = edge_clamp(DIM_W'(cons_y_r), DIM_W'(cons_height_r));
  assign out_x         = cons_c_r - TWO;

  always_comb begin
    o_out = '0;
    if (owed_r != '0) begin
      o_out.valid  = cons_step || tail_out;
      o_out.ctx    = owed_ctx_r;
      o_out.hclamp = owed_clamp;
      o_out.eol    = (owed_r == 2'd1);
      o_out.eof    = (owed_r == 2'd1) && owed_last_r;
    end else begin
      o_out.valid = cons_step && (cons_c_r >= TWO);
      o_out.ctx   = cons_ctx_r;
      if (out_x == '0) begin
        o_out.hclamp = CLAMP_LOW0;
      end else if (out_x == ONE) begin
        o_out.hclamp = CLAMP_LOW1;
      end else begin
        o_out.hclamp = CLAMP_NONE;
      end
      o_out.sof = (out_x == '0) && (cons_y_r == '0);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned BOUND_W = SIZE_W + 2;

  logic complete_line;

  assign complete_line = (cons_y_r == cons_height_r - ONE);

  logic [WORD_ADDR_W-1:0] read_word_r;
  logic                   ending_r;
  logic [    BOUND_W-1:0] ending_cycles_r;
  logic [    BOUND_W-1:0] ending_limit_r;

  // advance cycles from the take of a frame's last pixel to its last output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ending_r        <= 1'b0;
      ending_cycles_r <= '0;
      ending_limit_r  <= '0;
    end else if (take && i_px_eof) begin
      ending_r        <= 1'b1;
      ending_cycles_r <= '0;
      ending_limit_r  <= (BOUND_W'(wr_width_r) << 1) + BOUND_W'(2);
    end else if (ending_r) begin
      if (o_out.valid && o_out.eof) begin
        ending_r <= 1'b0;
      end
      if (advance) begin
        ending_cycles_r <= ending_cycles_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_rd_en) begin
      read_word_r <= o_rd_word;
    end
  end

  a_px_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_px_valid && !o_px_ready |=> i_px_valid && $stable(
      i_px_ctx
  ) && $stable(
      i_px_sof
  ));
  a_sof_between_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && i_px_sof |-> !wr_busy_r);
  a_pixel_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && !i_px_sof |-> wr_busy_r);
  a_eol_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> i_px_eol == take_col_last);
  a_eof_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> i_px_eof == (take_col_last && wr_row_r == wr_height_r - ONE));
  a_step_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    real_step |-> cons_state_r == CONS_INPUT && cons_c_r == wr_col_r && cons_y_r + TWO == wr_row_r
    && cons_rot_r == wr_lane_r);
  a_no_overtake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && !i_px_sof && cons_state_r == CONS_COMPLETE |-> wr_row_r < TWO
    && (wr_row_r[0] < complete_line || (wr_row_r[0] == complete_line && wr_col_r <= cons_c_r)));
  a_sof_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && i_px_sof && cons_state_r == CONS_COMPLETE |-> complete_step);
  a_write_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_flush && wr_row_r >= TWO |-> read_word_r == o_wr_word);
  a_write_behind_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_flush && cons_state_r == CONS_COMPLETE && wr_row_r[0] == complete_line
    |-> read_word_r >= o_wr_word);
  a_step_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cons_step |-> read_word_r == WORD_ADDR_W'(cons_c_r >> SP_INDEX_W));
  a_one_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cons_step && cons_c_r >= TWO |-> owed_r == '0);
  a_owed_line_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    owed_r == OWED_LINE_END |-> cons_c_r == '0);
  a_owed_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r != '0 |-> cons_c_r <= ONE);
  a_complete_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ending_r && advance && ending_cycles_r + 1'b1 == ending_limit_r |-> o_out.valid && o_out.eof);
  a_one_ending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && i_px_eof |-> !ending_r);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r <= CREDIT_W'(CREDITS));
  a_taken_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_taken |-> pending_r != '0);
  a_credit_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !advance |-> !o_out.valid && !o_push && (bypass_r || !o_px_ready));
  a_frames_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frames_r <= FRAMES_MAX);
  a_sent_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_sent |-> frames_r != '0);
  a_bypass_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bypass_r |-> frames_r == '0 && !wr_busy_r && cons_state_r == CONS_WAIT && owed_r == '0);
  a_wait_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cons_state_r == CONS_WAIT && wr_busy_r |-> wr_row_r < TWO);
  a_read_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_word_r == ((cons_state_r == CONS_WAIT) ? '0 : read_word(
      cons_c_r, cons_width_r
  )));
  a_read_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_en |-> 32'(o_rd_word) * SP_WORD_PIXELS < 32'(MAX_W));
`endif

endmodule
