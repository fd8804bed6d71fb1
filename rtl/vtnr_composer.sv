// =============================================================================
// vtnr_composer.sv : motion-field composer for references 2 to 4
// =============================================================================

module vtnr_composer
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t         [  NUM_CTX-1:0] i_ctx_table,
    input slot_commit_t [NUM_SLOTS-1:0] i_slot_commit,

    // descriptors from the fine estimator
    input  logic  i_desc_valid,
    output logic  o_desc_ready,
    input  desc_t i_desc,

    // descriptors to the confidence unit, every vector and SAD set
    output logic  o_desc_valid,
    input  logic  i_desc_ready,
    output desc_t o_desc,

    // field band of frame t-1, DMA read requester RD_FIELD
    output logic                     o_rd_req_valid,
    input  logic                     i_rd_req_ready,
    output dma_rd_req_t              o_rd_req,
    input  logic                     i_rd_valid,
    input  logic        [WORD_W-1:0] i_rd_data,
    input  logic                     i_rd_last,
    input  logic                     i_rd_err,

    // refinement windows posted to caches 1 to 3, answered with handles
    output logic        [NUM_REFS-2:0] o_post_valid,
    input  logic        [NUM_REFS-2:0] i_post_ready,
    output cache_post_t [NUM_REFS-2:0] o_post,
    input  handle_t     [NUM_REFS-2:0] i_post_handle,

    // current block from the line buffer
    output logic                 o_lb_req_valid,
    input  logic                 i_lb_req_ready,
    output lb_req_t              o_lb_req,
    input  logic                 i_lb_rsp_valid,
    input  logic    [WORD_W-1:0] i_lb_rsp_data,

    // refinement windows from caches 1 to 3
    output logic       [NUM_REFS-2:0] o_cache_req_valid,
    input  logic       [NUM_REFS-2:0] i_cache_req_ready,
    output cache_req_t [NUM_REFS-2:0] o_cache_req,
    input  logic       [NUM_REFS-2:0] i_cache_rsp_valid,
    input  cache_rsp_t [NUM_REFS-2:0] i_cache_rsp
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // A round trip of about 250 cycles over 64 cycles a block at 8x8 needs
  // five blocks in flight, and eight leave margin for misses.
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned REFINED = NUM_REFS - 1;
  localparam int unsigned ITEM_W = $bits(desc_t) + REFINED * $bits(vec_t);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // band
  logic                                                                band_start;
  logic        [             FRAME_W-1:0]                              band_frame;
  logic        [              SLOT_W-1:0]                              band_slot;
  logic        [              ADDR_W-1:0]                              band_base;
  logic        [               CTX_W-1:0]                              cur_ctx;
  logic        [                BY_W-1:0]                              cur_by;
  logic        [                BY_W-1:0]                              query_ey;
  logic                                                                query_ready;
  logic                                                                query_failed;
  logic                                                                entry_rd;
  logic        [                BX_W-1:0]                              entry_ex;
  band_entry_t                                                         entry;

  // front to FIFO
  logic                                                                front_valid;
  logic                                                                front_ready;
  desc_t                                                               front_desc;
  vec_t        [             REFINED-1:0]                              front_pred;

  // FIFO to loader
  logic                                                                item_valid;
  logic                                                                item_ready;
  desc_t                                                               item_desc;
  vec_t        [             REFINED-1:0]                              item_pred;
  logic        [$clog2(FIFO_DEPTH+1)-1:0]                              item_count;

  // loader to engine
  logic        [                     1:0]                              slot_ready;
  logic                                                                slot_free;
  logic                                                                slot_sel;
  desc_t                                                               slot_desc;
  logic                                                                slot_bypass;
  logic        [                     2:0]                              slot_refs;
  vec_t        [             REFINED-1:0]                              slot_pred;
  logic        [             REFINED-1:0]                              slot_poison;
  vec_comp_t   [             REFINED-1:0]                              slot_low_x;
  vec_comp_t   [             REFINED-1:0]                              slot_low_y;
  logic                                                                slot_block16;
  logic        [             RANGE_W-1:0]                              slot_range;
  logic        [             REFINED-1:0][   LEVEL_W-1:0]              slot_offset;

  logic                                                                cur_wr;
  logic                                                                cur_slot;
  logic        [                     3:0]                              cur_line;
  logic        [        STRIP_PIXELS-1:0][   PIXEL_W-1:0]              cur_data;
  logic        [             REFINED-1:0]                              window_wr;
  logic                                                                window_slot;
  logic        [             REFINED-1:0][           4:0]              window_line;
  logic        [             REFINED-1:0]                              window_part;
  logic        [             REFINED-1:0][SEG_PIXELS-1:0][PIXEL_W-1:0] window_data;

  // ===========================================================================
  // Front stage and field band
  // ===========================================================================

  vtnr_composer_front u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx_table   (i_ctx_table),
      .i_desc_valid  (i_desc_valid),
      .o_desc_ready  (o_desc_ready),
      .i_desc        (i_desc),
      .o_band_start  (band_start),
      .o_band_frame  (band_frame),
      .o_band_slot   (band_slot),
      .o_band_base   (band_base),
      .o_cur_ctx     (cur_ctx),
      .o_cur_by      (cur_by),
      .o_query_ey    (query_ey),
      .i_query_ready (query_ready),
      .i_query_failed(query_failed),
      .o_entry_rd    (entry_rd),
      .o_entry_ex    (entry_ex),
      .i_entry       (entry),
      .o_post_valid  (o_post_valid),
      .i_post_ready  (i_post_ready),
      .o_post        (o_post),
      .i_post_handle (i_post_handle),
      .o_item_valid  (front_valid),
      .i_item_ready  (front_ready),
      .o_item_desc   (front_desc),
      .o_item_pred   (front_pred)
  );


  vtnr_composer_band u_band (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot_commit   (i_slot_commit),
      .i_start         (band_start),
      .i_start_ctx     (front_desc.ctx),
      .i_start_frame   (band_frame),
      .i_start_slot    (band_slot),
      .i_start_base    (band_base),
      .i_start_blocks_x(i_ctx_table[front_desc.ctx].geom.blocks_x),
      .i_start_blocks_y(i_ctx_table[front_desc.ctx].geom.blocks_y),
      .i_start_block16 (i_ctx_table[front_desc.ctx].cfg.block16),
      .i_start_range   (i_ctx_table[front_desc.ctx].cfg.search_range),
      .i_start_height  (i_ctx_table[front_desc.ctx].cfg.height),
      .i_cur_ctx       (cur_ctx),
      .i_cur_by        (cur_by),
      .i_query_ey      (query_ey),
      .o_query_ready   (query_ready),
      .o_query_failed  (query_failed),
      .i_entry_rd      (entry_rd),
      .i_entry_ex      (entry_ex),
      .o_entry         (entry),
      .o_rd_req_valid  (o_rd_req_valid),
      .i_rd_req_ready  (i_rd_req_ready),
      .o_rd_req        (o_rd_req),
      .i_rd_valid      (i_rd_valid),
      .i_rd_data       (i_rd_data),
      .i_rd_last       (i_rd_last),
      .i_rd_err        (i_rd_err)
  );

  // ===========================================================================
  // Block FIFO
  // ===========================================================================

  vtnr_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(front_valid),
      .o_ready(front_ready),
      .i_data ({front_desc, front_pred}),
      .o_valid(item_valid),
      .i_ready(item_ready),
      .o_data ({item_desc, item_pred}),
      .o_count(item_count)
  );

  // ===========================================================================
  // Loads and refinement
  // ===========================================================================

  vtnr_composer_load u_load (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx_table      (i_ctx_table),
      .i_item_valid     (item_valid),
      .o_item_ready     (item_ready),
      .i_item_desc      (item_desc),
      .i_item_pred      (item_pred),
      .o_slot_ready     (slot_ready),
      .i_slot_free      (slot_free),
      .o_slot_desc      (slot_desc),
      .o_slot_bypass    (slot_bypass),
      .o_slot_refs      (slot_refs),
      .o_slot_pred      (slot_pred),
      .o_slot_poison    (slot_poison),
      .o_slot_low_x     (slot_low_x),
      .o_slot_low_y     (slot_low_y),
      .o_slot_block16   (slot_block16),
      .o_slot_range     (slot_range),
      .o_slot_offset    (slot_offset),
      .i_slot_sel       (slot_sel),
      .o_cur_wr         (cur_wr),
      .o_cur_slot       (cur_slot),
      .o_cur_line       (cur_line),
      .o_cur_data       (cur_data),
      .o_window_wr      (window_wr),
      .o_window_slot    (window_slot),
      .o_window_line    (window_line),
      .o_window_part    (window_part),
      .o_window_data    (window_data),
      .o_lb_req_valid   (o_lb_req_valid),
      .i_lb_req_ready   (i_lb_req_ready),
      .o_lb_req         (o_lb_req),
      .i_lb_rsp_valid   (i_lb_rsp_valid),
      .i_lb_rsp_data    (i_lb_rsp_data),
      .o_cache_req_valid(o_cache_req_valid),
      .i_cache_req_ready(i_cache_req_ready),
      .o_cache_req      (o_cache_req),
      .i_cache_rsp_valid(i_cache_rsp_valid),
      .i_cache_rsp      (i_cache_rsp)
  );

  vtnr_composer_refine u_refine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_slot_ready  (slot_ready),
      .o_slot_free   (slot_free),
      .o_slot_sel    (slot_sel),
      .i_slot_desc   (slot_desc),
      .i_slot_bypass (slot_bypass),
      .i_slot_refs   (slot_refs),
      .i_slot_pred   (slot_pred),
      .i_slot_poison (slot_poison),
      .i_slot_low_x  (slot_low_x),
      .i_slot_low_y  (slot_low_y),
      .i_slot_block16(slot_block16),
      .i_slot_range  (slot_range),
      .i_slot_offset (slot_offset),
      .i_cur_wr      (cur_wr),
      .i_cur_slot    (cur_slot),
      .i_cur_line    (cur_line),
      .i_cur_data    (cur_data),
      .i_window_wr   (window_wr),
      .i_window_slot (window_slot),
      .i_window_line (window_line),
      .i_window_part (window_part),
      .i_window_data (window_data),
      .o_desc_valid  (o_desc_valid),
      .i_desc_ready  (i_desc_ready),
      .o_desc        (o_desc)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Blocks leave in the order they came, so a lost block fails a_in_order.
  localparam int unsigned TRACK_W = BX_W + BY_W + CTX_W;
  localparam int unsigned TRACK_DEPTH = 16;

  logic [          TRACK_DEPTH-1:0][TRACK_W-1:0] track_r;
  logic [$clog2(TRACK_DEPTH+1)-1:0]              track_count_r;
  logic                                          track_in;
  logic                                          track_out;

  assign track_in  = i_desc_valid && o_desc_ready;
  assign track_out = o_desc_valid && i_desc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_count_r <= '0;
    end else begin
      track_count_r <= track_count_r + track_in - track_out;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [TRACK_DEPTH-1:0][TRACK_W-1:0] shifted;
    shifted = track_r;
    if (track_out) begin
      shifted = shifted >> TRACK_W;
    end
    if (track_in) begin
      shifted[track_count_r-track_out] = {i_desc.ctx, i_desc.by, i_desc.bx};
    end
    track_r <= shifted;
  end

  a_track_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(track_count_r) <= TRACK_DEPTH);
  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_out |-> (track_count_r != '0) && (track_r[0] == {o_desc.ctx, o_desc.by, o_desc.bx}));
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(item_count) <= FIFO_DEPTH);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      o_desc
  ));
  a_offset_k1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_ready[slot_sel] && (i_ctx_table[slot_desc.ctx].cfg.angles < ANGLES_W'(2)) |->
      slot_offset == '0);
  a_lb_rsp_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_req_valid && i_lb_req_ready |-> ##LB_RD_LATENCY i_lb_rsp_valid);
`endif

endmodule
