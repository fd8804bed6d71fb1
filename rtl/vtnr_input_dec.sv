// =============================================================================
// vtnr_input_dec.sv : 4x4 decimator and decimated-line writer
// =============================================================================

module vtnr_input_dec
  import vtnr_pkg::*;
#(
    parameter int unsigned DATA_DEPTH = MAX_WIDTH / (DEC_FACTOR * STRIP_PIXELS),
    parameter int unsigned REQ_DEPTH  = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // one pixel of the frame, accepted or filled
    input logic i_valid,
    input logic [PIXEL_W-1:0] i_pix,
    input logic [DEC_W-1:0] i_column,  // decimated column, x / 4
    input logic i_group_first,  // x mod 4 = 0
    input logic i_group_last,  // x mod 4 = 3, or x = W-1
    input logic [1:0] i_column_copies,  // group columns past W-1
    input logic i_line_first,  // y mod 4 = 0
    input logic i_line_out,  // y mod 4 = 3, or y = H-1
    input logic [2:0] i_line_weight,  // times this line counts on an output line
    input logic i_line_end,  // x = W-1
    input dma_wr_req_t i_req,  // request of this decimated line, at its line end
    input logic [CTX_W-1:0] i_ctx,
    input logic [DEC_GROUP_W-1:0] i_group,  // ring group of the decimated line

    // DMA write requester
    output logic                     o_req_valid,
    input  logic                     i_req_ready,
    output dma_wr_req_t              o_req,
    output logic                     o_data_valid,
    input  logic                     i_data_ready,
    output logic        [WORD_W-1:0] o_data,

    // the same beats to the coarse estimator, never stalled
    output logic      o_cur_valid,
    output dec_beat_t o_cur
);

  localparam int unsigned COLUMNS = MAX_WIDTH / DEC_FACTOR;
  localparam int unsigned COLUMN_W = $clog2(COLUMNS);
  localparam int unsigned GROUP_SUM_W = PIXEL_W + 2;  // 4 pixels of one line
  localparam int unsigned ACC_W = PIXEL_W + 4;  // 16 pixels
  localparam int unsigned LANE_W = $clog2(STRIP_PIXELS);
  localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 5);
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned PUSH_COPIES = STRIP_PIXELS + 2;  // lanes, header, FIFO

  logic        [ GROUP_SUM_W-1:0]              run_r;
  logic        [ GROUP_SUM_W-1:0]              run_sum;
  logic                                        acc_rd_en;
  logic                                        acc_rd_pending_r;
  logic        [       ACC_W-1:0]              acc_rdata;
  logic        [       ACC_W-1:0]              acc_hold_r;
  logic        [       ACC_W-1:0]              acc_value;
  dma_wr_req_t                                 req_hold_r;

  logic                                        s2_valid_r;
  logic        [ GROUP_SUM_W-1:0]              s2_run_r;
  logic        [     PIXEL_W-1:0]              s2_pix_r;
  logic        [             1:0]              s2_copies_r;
  logic                                        s2_line_first_r;
  logic                                        s2_line_out_r;
  logic        [             2:0]              s2_weight_r;
  logic        [    COLUMN_W-1:0]              s2_column_r;
  logic                                        s2_line_end_r;
  logic        [       CTX_W-1:0]              s2_ctx_r;
  logic        [ DEC_GROUP_W-1:0]              s2_group_r;

  logic                                        s3_valid_r;
  logic        [ GROUP_SUM_W-1:0]              s3_group_sum_r;
  logic        [       ACC_W-1:0]              s3_acc_r;
  logic                                        s3_line_out_r;
  logic        [             2:0]              s3_weight_r;
  logic        [    COLUMN_W-1:0]              s3_column_r;
  logic                                        s3_line_end_r;
  logic        [       CTX_W-1:0]              s3_ctx_r;
  logic        [ DEC_GROUP_W-1:0]              s3_group_r;

  logic                                        s4_valid_r;
  logic        [       ACC_W-1:0]              s4_sum_r;
  logic                                        s4_line_out_r;
  logic        [    COLUMN_W-1:0]              s4_column_r;
  logic                                        s4_line_end_r;
  logic        [       CTX_W-1:0]              s4_ctx_r;
  logic        [ DEC_GROUP_W-1:0]              s4_group_r;

  // Lane selects and enables of stage 4 are decoded a stage early, and the
  // enables are copied so that no flop drives more than one lane. The copies
  // are kept apart in synthesis, which would otherwise join equal registers.
  logic        [STRIP_PIXELS-1:0]              s4_below_r;
  logic        [STRIP_PIXELS-1:0]              s4_at_r;
  (* keep *)
  logic        [STRIP_PIXELS-1:0]              s4_write_r;
  (* keep *)
  logic        [ PUSH_COPIES-1:0]              s4_push_r;

  logic        [     PIXEL_W-1:0]              sample;
  logic        [      LANE_W-1:0]              lane;
  logic                                        beat_push;
  logic                                        line_push;
  logic        [STRIP_PIXELS-1:0][PIXEL_W-1:0] beat_r;
  logic        [STRIP_PIXELS-1:0][PIXEL_W-1:0] beat_word;
  logic                                        cur_valid_r;
  dec_beat_t                                   cur_r;

  logic                                        data_ready;
  logic        [DATA_COUNT_W-1:0]              data_count;
  logic                                        req_fifo_ready;
  logic        [ REQ_COUNT_W-1:0]              req_count;

  // ===========================================================================
  // Line sum of one group
  // ===========================================================================

  assign run_sum = (i_group_first ? '0 : run_r) + GROUP_SUM_W'(i_pix);

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      run_r <= run_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_line_end && i_line_out) begin
      req_hold_r <= i_req;
    end
  end

  // ===========================================================================
  // Column accumulator read
  // ===========================================================================

  assign acc_rd_en = i_valid && i_group_first && !i_line_first;
  assign acc_value = acc_rd_pending_r ? acc_rdata : acc_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_rd_pending_r <= 1'b0;
    end else begin
      acc_rd_pending_r <= acc_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_rd_pending_r) begin
      acc_hold_r <= acc_rdata;
    end
  end

  vtnr_ram_1r1w #(
      .DEPTH(COLUMNS),
      .WIDTH(ACC_W)
  ) u_acc_ram (
      .i_clk    (i_clk),
      .i_wr_en  (s4_valid_r && !s4_line_out_r),
      .i_wr_addr(s4_column_r),
      .i_wr_data(s4_sum_r),
      .i_rd_en  (acc_rd_en),
      .i_rd_addr(COLUMN_W'(i_column)),
      .o_rd_data(acc_rdata)
  );

  // ===========================================================================
  // Stages 2 to 4
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= i_valid && i_group_last;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_group_last) begin
      s2_run_r        <= run_sum;
      s2_pix_r        <= i_pix;
      s2_copies_r     <= i_column_copies;
      s2_line_first_r <= i_line_first;
      s2_line_out_r   <= i_line_out;
      s2_weight_r     <= i_line_out ? i_line_weight : 3'd1;
      s2_column_r     <= COLUMN_W'(i_column);
      s2_line_end_r   <= i_line_end;
      s2_ctx_r        <= i_ctx;
      s2_group_r      <= i_group;
    end
  end

  // right-edge copies
  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_group_sum_r <= s2_run_r + GROUP_SUM_W'(s2_pix_r) * GROUP_SUM_W'(s2_copies_r);
      s3_acc_r       <= s2_line_first_r ? '0 : acc_value;
      s3_line_out_r  <= s2_line_out_r;
      s3_weight_r    <= s2_weight_r;
      s3_column_r    <= s2_column_r;
      s3_line_end_r  <= s2_line_end_r;
      s3_ctx_r       <= s2_ctx_r;
      s3_group_r     <= s2_group_r;
    end
  end

  // bottom-edge copies
  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_sum_r      <= s3_acc_r + ACC_W'(s3_group_sum_r) * ACC_W'(s3_weight_r);
      s4_line_out_r <= s3_line_out_r;
      s4_column_r   <= s3_column_r;
      s4_line_end_r <= s3_line_end_r;
      s4_ctx_r      <= s3_ctx_r;
      s4_group_r    <= s3_group_r;
    end
  end

  // ===========================================================================
  // Beat assembly
  // ===========================================================================

  // A 16-sample sum stays below 2^20, so the rounded sample fits 16 bits.
  assign sample    = PIXEL_W'((s4_sum_r + ACC_W'(8)) >> 4);
  assign lane      = s3_column_r[LANE_W-1:0];
  assign line_push = s4_valid_r && s4_line_out_r && s4_line_end_r;
  assign beat_push = s4_push_r[STRIP_PIXELS+1];

  // stage 4 enables
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_write_r <= '0;
      s4_push_r  <= '0;
    end else begin
      for (int copy = 0; copy < STRIP_PIXELS; copy++) begin
        s4_write_r[copy] <= s3_valid_r && s3_line_out_r;
      end
      for (int copy = 0; copy < PUSH_COPIES; copy++) begin
        s4_push_r[copy] <= s3_valid_r && s3_line_out_r && ((&lane) || s3_line_end_r);
      end
    end
  end

  // lanes past the line end are zero
  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      for (int index = 0; index < STRIP_PIXELS; index++) begin
        if (index < 32'(lane)) begin
          s4_below_r[index] <= 1'b1;
          s4_at_r[index]    <= 1'b0;
        end else if (index == 32'(lane)) begin
          s4_below_r[index] <= 1'b0;
          s4_at_r[index]    <= 1'b1;
        end else begin
          s4_below_r[index] <= 1'b0;
          s4_at_r[index]    <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < STRIP_PIXELS; index++) begin
      if (s4_below_r[index]) begin
        beat_word[index] = beat_r[index];
      end else if (s4_at_r[index]) begin
        beat_word[index] = sample;
      end else begin
        beat_word[index] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < STRIP_PIXELS; index++) begin
      if (s4_write_r[index]) begin
        beat_r[index] <= beat_word[index];
      end
    end
  end

  // ===========================================================================
  // Current decimated beats
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else begin
      cur_valid_r <= s4_push_r[STRIP_PIXELS];
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_push_r[STRIP_PIXELS]) begin
      cur_r.ctx   <= s4_ctx_r;
      cur_r.group <= s4_group_r;
      cur_r.beat  <= DEC_BEAT_W'(s4_column_r >> LANE_W);
      cur_r.last  <= s4_line_end_r;
    end
    for (int index = 0; index < STRIP_PIXELS; index++) begin
      if (s4_push_r[index]) begin
        cur_r.data[index*PIXEL_W+:PIXEL_W] <= beat_word[index];
      end
    end
  end

  assign o_cur_valid = cur_valid_r;
  assign o_cur       = cur_r;

  // ===========================================================================
  // Data and request FIFOs
  // ===========================================================================

  // A request enters its FIFO with the last beat of its line, so the DMA
  // never waits for decimated data inside a burst.
  vtnr_fifo_ram #(
      .WIDTH(WORD_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_push),
      .o_ready(data_ready),
      .i_data (beat_word),
      .o_valid(o_data_valid),
      .i_ready(i_data_ready),
      .o_data (o_data),
      .o_count(data_count)
  );

  vtnr_fifo #(
      .WIDTH($bits(dma_wr_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(line_push),
      .o_ready(req_fifo_ready),
      .i_data (req_hold_r),
      .o_valid(o_req_valid),
      .i_ready(i_req_ready),
      .o_data (o_req),
      .o_count(req_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_data_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> data_ready);
  a_req_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_push |-> req_fifo_ready);
  a_data_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(data_count) <= DATA_DEPTH + 3);
  a_req_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(req_count) <= REQ_DEPTH);
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_data_valid && !i_data_ready |=> o_data_valid && $stable(
      o_data
  ));
  a_column_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (32'(i_column) < COLUMNS));

  // beat and group order of the current decimated lines
  logic                   cur_seen_r;
  logic [      CTX_W-1:0] prev_ctx_r;
  logic [DEC_GROUP_W-1:0] prev_group_r;
  logic [ DEC_BEAT_W-1:0] prev_beat_r;
  logic                   prev_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_seen_r <= 1'b0;
    end else if (cur_valid_r) begin
      cur_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cur_valid_r) begin
      prev_ctx_r   <= cur_r.ctx;
      prev_group_r <= cur_r.group;
      prev_beat_r  <= cur_r.beat;
      prev_last_r  <= cur_r.last;
    end
  end

  a_cur_beat_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_valid_r && cur_seen_r && !prev_last_r |->
      cur_r.ctx == prev_ctx_r && cur_r.group == prev_group_r && cur_r.beat == prev_beat_r + 1'b1);
  a_cur_line_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_valid_r && (!cur_seen_r || prev_last_r) |-> cur_r.beat == '0);
  a_cur_next_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_valid_r && cur_seen_r && prev_last_r && cur_r.ctx == prev_ctx_r
      |-> cur_r.group == prev_group_r + 1'b1);
  a_cur_frame_first_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_valid_r && cur_seen_r && prev_last_r && cur_r.ctx != prev_ctx_r |-> !cur_r.group[0]);

  // beats of taken requests not yet sent
  int unsigned owed_beats;
  logic        req_pop;
  logic        data_pop;

  assign req_pop  = o_req_valid && i_req_ready;
  assign data_pop = o_data_valid && i_data_ready;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_beats <= 0;
    end else begin
      owed_beats <= owed_beats + (req_pop ? 32'(o_req.beats) : 0) - (data_pop ? 1 : 0);
    end
  end

  a_data_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_pop |-> owed_beats != 0);
  a_data_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(data_count) >= owed_beats + (o_req_valid ? 32'(o_req.beats) : 0));
`endif

endmodule
