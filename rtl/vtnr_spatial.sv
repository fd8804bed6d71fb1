// =============================================================================
// vtnr_spatial.sv : spatial speckle filter and AXI4-Stream video out
// =============================================================================

module vtnr_spatial
  import vtnr_pkg::*;
  import vtnr_spatial_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the size and the spatial filter settings of a context are used.
    input ctx_t [NUM_CTX-1:0] i_ctx_table,
    /* verilator lint_on UNUSEDSIGNAL */

    // raster stream from the emitter
    input  logic i_px_valid,
    output logic o_px_ready,
    input  px_t  i_px,

    // AXI4-Stream video out
    output logic               o_m_tvalid,
    input  logic               i_m_tready,
    output logic [PIXEL_W-1:0] o_m_tdata,
    output logic               o_m_tuser,
    output logic               o_m_tlast,

    output logic             o_px_sent,
    output logic             o_frame_sent,
    output logic [CTX_W-1:0] o_frame_sent_ctx
);

  // ===========================================================================
  // Parameters and signals
  // ===========================================================================

  localparam int unsigned WORDS = MAX_WIDTH / SP_WORD_PIXELS;
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);
  localparam int unsigned QUEUE_COUNT_W = $clog2(SP_QUEUE_DEPTH + 1);

  logic                           bypass;
  logic                           bypass_hold;
  logic                           px_enable;
  logic      [         DIM_W-1:0] px_width;
  logic      [         DIM_W-1:0] px_height;
  logic                           frame_sent_now;

  logic                           wr_valid;
  logic      [     SP_LANE_W-1:0] wr_lane;
  logic      [   WORD_ADDR_W-1:0] wr_word;
  logic      [    SP_INDEX_W-1:0] wr_index;
  logic                           wr_flush;
  logic                           rd_en;
  logic      [   WORD_ADDR_W-1:0] rd_word;

  logic                           push;
  logic      [     SP_LANE_W-1:0] push_rot;
  logic      [    SP_INDEX_W-1:0] push_index;
  clamp_e                         push_vclamp;
  sp_out_t                        push_out;
  sample_t   [SP_STORE_LINES-1:0] column;

  window_t                        window;
  sp_out_t                        window_out;
  /* verilator lint_off UNUSEDSIGNAL */
  // The edge repeat of an output pixel is spent inside the datapath.
  sp_out_t                        filter_out;
  /* verilator lint_on UNUSEDSIGNAL */
  sample_t                        filter_pixel;

  sp_queue_t                      queue_in;
  sp_queue_t                      queue_out;
  logic                           queue_ready;
  logic                           queue_valid;
  logic                           queue_pop;
  logic      [ QUEUE_COUNT_W-1:0] queue_count;
  logic                           head_valid_r;
  sp_queue_t                      head_r;
  logic                           head_taken;

  logic                           taken;
  logic                           px_sent_r;
  logic                           frame_sent_r;
  logic      [         CTX_W-1:0] frame_sent_ctx_r;

  // ===========================================================================
  // Settings of the presented pixel's frame
  // ===========================================================================

  assign px_enable = i_ctx_table[i_px.ctx].cfg.sp_enable;
  assign px_width  = i_ctx_table[i_px.ctx].cfg.width;
  assign px_height = i_ctx_table[i_px.ctx].cfg.height;

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  vtnr_spatial_ctrl u_ctrl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_out_taken  (head_taken),
      .i_m_tready   (i_m_tready),
      .i_px_valid   (i_px_valid),
      .o_px_ready   (o_px_ready),
      .i_px_ctx     (i_px.ctx),
      .i_px_sof     (i_px.sof),
      .i_px_eol     (i_px.eol),
      .i_px_eof     (i_px.eof),
      .i_px_enable  (px_enable),
      .i_px_width   (px_width),
      .i_px_height  (px_height),
      .i_frame_sent (frame_sent_now),
      .o_bypass     (bypass),
      .o_bypass_hold(bypass_hold),
      .o_wr_valid   (wr_valid),
      .o_wr_lane    (wr_lane),
      .o_wr_word    (wr_word),
      .o_wr_index   (wr_index),
      .o_wr_flush   (wr_flush),
      .o_rd_en      (rd_en),
      .o_rd_word    (rd_word),
      .o_push       (push),
      .o_push_rot   (push_rot),
      .o_push_index (push_index),
      .o_push_vclamp(push_vclamp),
      .o_out        (push_out)
  );

  // ===========================================================================
  // Line store
  // ===========================================================================

  vtnr_spatial_store u_store (
      .i_clk     (i_clk),
      .i_wr_valid(wr_valid),
      .i_wr_lane (wr_lane),
      .i_wr_word (wr_word),
      .i_wr_index(wr_index),
      .i_wr_flush(wr_flush),
      .i_wr_data (i_px.data),
      .i_rd_en   (rd_en),
      .i_rd_word (rd_word),
      .i_rot     (push_rot),
      .i_index   (push_index),
      .o_column  (column)
  );

  // ===========================================================================
  // Window and datapath
  // ===========================================================================

  vtnr_spatial_window u_window (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (push),
      .i_column(column),
      .i_arrive(i_px.data),
      .i_vclamp(push_vclamp),
      .i_out   (push_out),
      .o_window(window),
      .o_out   (window_out)
  );

  vtnr_spatial_shape u_shape (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ctx_table(i_ctx_table),
      .i_window   (window),
      .i_out      (window_out),
      .o_out      (filter_out),
      .o_pixel    (filter_pixel)
  );

  // ===========================================================================
  // Output queue
  // ===========================================================================

  // Every output enters the queue, which the credits keep from filling, and
  // the head register alone sees output TREADY.
  assign queue_in = '{
          ctx: filter_out.ctx,
          sof: filter_out.sof,
          eol: filter_out.eol,
          eof: filter_out.eof,
          data: filter_pixel
      };

  vtnr_fifo #(
      .WIDTH($bits(sp_queue_t)),
      .DEPTH(SP_QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(filter_out.valid),
      .o_ready(queue_ready),
      .i_data (queue_in),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_out),
      .o_count(queue_count)
  );

  assign head_taken = head_valid_r && i_m_tready;
  assign queue_pop  = !head_valid_r || i_m_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (queue_pop) begin
      head_valid_r <= queue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop && queue_valid) begin
      head_r <= queue_out;
    end
  end

  // ===========================================================================
  // Output port
  // ===========================================================================

  // A frame with the filter off passes through combinationally. The select
  // is a register, so the filtered path stays flop to port.
  always_comb begin
    if (bypass) begin
      o_m_tvalid = i_rst_n && i_px_valid && !bypass_hold;
      o_m_tdata  = i_px.data;
      o_m_tuser  = i_px.sof;
      o_m_tlast  = i_px.eol;
    end else begin
      o_m_tvalid = i_rst_n && head_valid_r;
      o_m_tdata  = head_r.data;
      o_m_tuser  = head_r.sof;
      o_m_tlast  = head_r.eol;
    end
  end

  assign taken          = o_m_tvalid && i_m_tready;
  assign frame_sent_now = head_taken && head_r.eof;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      px_sent_r        <= 1'b0;
      frame_sent_r     <= 1'b0;
      frame_sent_ctx_r <= '0;
    end else begin
      px_sent_r    <= taken;
      frame_sent_r <= taken && (bypass ? i_px.eof : head_r.eof);
      if (taken && (bypass ? i_px.eof : head_r.eof)) begin
        frame_sent_ctx_r <= bypass ? i_px.ctx : head_r.ctx;
      end
    end
  end

  assign o_px_sent        = px_sent_r;
  assign o_frame_sent     = frame_sent_r;
  assign o_frame_sent_ctx = frame_sent_ctx_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_px_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_px_valid && !o_px_ready |=> i_px_valid && $stable(
      i_px
  ));
  a_axis_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_tvalid && !i_m_tready |=> o_m_tvalid && $stable(
      o_m_tdata
  ) && $stable(
      o_m_tuser
  ) && $stable(
      o_m_tlast
  ));
  a_bypass_through :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bypass && !bypass_hold |-> o_px_ready == i_m_tready && o_m_tvalid == i_px_valid);
  a_filter_empty_in_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bypass |-> !filter_out.valid && !queue_valid && !head_valid_r);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filter_out.valid |-> queue_ready);
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(queue_count) + 32'(head_valid_r) <= SP_QUEUE_DEPTH);
`endif

endmodule
