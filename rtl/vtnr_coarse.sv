// =============================================================================
// vtnr_coarse.sv : coarse motion estimator on decimated frames
// =============================================================================

module vtnr_coarse
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t         [  NUM_CTX-1:0] i_ctx_table,
    input slot_commit_t [NUM_SLOTS-1:0] i_slot_commit,

    // current decimated lines from the input stage, never stalled
    input logic      i_dec_valid,
    input dec_beat_t i_dec,

    // descriptors from the scheduler
    input  logic  i_desc_valid,
    output logic  o_desc_ready,
    input  desc_t i_desc,

    // descriptors to the fine estimator, coarse vector set
    output logic  o_desc_valid,
    input  logic  i_desc_ready,
    output desc_t o_desc,

    // fine search window of frame t-1, posted to cache 0
    output logic        o_post_valid,
    input  logic        i_post_ready,
    output cache_post_t o_post,
    input  handle_t     i_post_handle,

    // decimated band of frame t-1, DMA read requester RD_DEC
    output logic                     o_rd_req_valid,
    input  logic                     i_rd_req_ready,
    output dma_rd_req_t              o_rd_req,
    input  logic                     i_rd_valid,
    input  logic        [WORD_W-1:0] i_rd_data,
    input  logic                     i_rd_last,
    input  logic                     i_rd_err
);

  localparam int unsigned ROWS = 4 + 2 * MAX_COARSE;  // 12
  localparam int unsigned COLUMNS = 8 + 2 * MAX_COARSE;  // 16
  localparam int unsigned STEP_W = 4;
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned FINE_MARGIN = 3;
  localparam int unsigned PLAIN_W = PIXEL_W + 6;
  localparam int unsigned SUBSAMPLE_W = 3;
  localparam int unsigned PEN_W = PENALTY_W + 9;
  localparam int unsigned GRID = 2 * MAX_COARSE + 1;

  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [SUBSAMPLE_W-1:0] offset_t;

  // ===========================================================================
  // Block load
  // ===========================================================================

  logic                                          buffer_full;
  logic                                          transfer;
  desc_t                                         load_desc;
  logic                                          has_ref;
  logic                                          block16;
  logic                                          load_lost;
  logic                                          zero_mean;
  logic  [        2:0]                           steps;
  logic  [RANGE_W-1:0]                           range;
  logic  [  PEN_W-1:0]                           pen;
  logic  [   ROWS-1:0][COLUMNS-1:0][PIXEL_W-1:0] window;
  logic  [        3:0][        7:0][PIXEL_W-1:0] cur;
  logic  [        7:0][        2:0]              column_offset;
  logic  [        3:0][        1:0]              row_offset;

  vtnr_coarse_load u_load (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx_table    (i_ctx_table),
      .i_slot_commit  (i_slot_commit),
      .i_dec_valid    (i_dec_valid),
      .i_dec          (i_dec),
      .i_desc_valid   (i_desc_valid),
      .o_desc_ready   (o_desc_ready),
      .i_desc         (i_desc),
      .o_rd_req_valid (o_rd_req_valid),
      .i_rd_req_ready (i_rd_req_ready),
      .o_rd_req       (o_rd_req),
      .i_rd_valid     (i_rd_valid),
      .i_rd_data      (i_rd_data),
      .i_rd_last      (i_rd_last),
      .i_rd_err       (i_rd_err),
      .o_full         (buffer_full),
      .i_transfer     (transfer),
      .o_desc         (load_desc),
      .o_has_ref      (has_ref),
      .o_block16      (block16),
      .o_lost         (load_lost),
      .o_zero_mean    (zero_mean),
      .o_steps        (steps),
      .o_range        (range),
      .o_pen          (pen),
      .o_window       (window),
      .o_cur          (cur),
      .o_column_offset(column_offset),
      .o_row_offset   (row_offset)
  );

  // ===========================================================================
  // Block slots
  // ===========================================================================

  // Past the load buffer a block holds one of two slots, each with its own
  // SAD bank, so the next block's SADs are found while the one before it runs
  // the penalised loop or waits for the result stage. A slot is freed two
  // cycles after its block moves on, once the sub-sample offset has read its
  // bank.
  typedef struct packed {
    desc_t      desc;
    logic       has_ref;
    logic       lost;
    pos_t       range;
    logic [5:0] size;
    logic [2:0] steps;
    pos_t       block_x;
    pos_t       block_y;
  } slot_t;

  slot_t [1:0] slot_r;
  logic  [1:0] slot_used_r;
  logic  [1:0] slot_ready_r;
  logic        fill_bank_r;
  logic        head_bank_r;
  logic        engine_bank_r;
  logic  [1:0] free_r;
  logic  [1:0] free_bank_r;
  logic        loop_busy_r;
  logic        loop_done_r;
  logic        loop_start;
  slot_t       head_slot;
  logic        head_done;
  logic        search_start;
  logic        search_busy;
  logic        search_done;
  logic        select_done;
  step_t       best_x;
  step_t       best_y;
  logic        result_move;

  assign head_slot = slot_r[head_bank_r];
  assign transfer = buffer_full && !slot_used_r[fill_bank_r] && (!has_ref || !search_busy);
  assign search_start = transfer && has_ref;
  assign loop_start   = slot_used_r[head_bank_r] && slot_ready_r[head_bank_r] &&
                        head_slot.has_ref && !loop_busy_r && !loop_done_r;
  assign head_done = head_slot.has_ref ? loop_done_r : slot_ready_r[head_bank_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_used_r   <= '0;
      slot_ready_r  <= '0;
      fill_bank_r   <= 1'b0;
      head_bank_r   <= 1'b0;
      engine_bank_r <= 1'b0;
      free_r        <= '0;
      free_bank_r   <= '0;
      loop_busy_r   <= 1'b0;
      loop_done_r   <= 1'b0;
    end else begin
      if (free_r[1]) begin
        slot_used_r[free_bank_r[1]]  <= 1'b0;
        slot_ready_r[free_bank_r[1]] <= 1'b0;
      end
      if (search_done) begin
        slot_ready_r[engine_bank_r] <= 1'b1;
      end
      if (transfer) begin
        slot_used_r[fill_bank_r]  <= 1'b1;
        slot_ready_r[fill_bank_r] <= !has_ref;
        fill_bank_r               <= !fill_bank_r;
      end
      if (search_start) begin
        engine_bank_r <= fill_bank_r;
      end

      if (loop_start) begin
        loop_busy_r <= 1'b1;
      end else if (select_done) begin
        loop_busy_r <= 1'b0;
        loop_done_r <= 1'b1;
      end else if (result_move) begin
        loop_done_r <= 1'b0;
      end

      free_r      <= {free_r[0], result_move};
      free_bank_r <= {free_bank_r[0], head_bank_r};
      if (result_move) begin
        head_bank_r <= !head_bank_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (transfer) begin
      slot_r[fill_bank_r].desc <= load_desc;
      slot_r[fill_bank_r].has_ref <= has_ref;
      slot_r[fill_bank_r].lost <= load_lost;
      slot_r[fill_bank_r].range <= pos_t'(range);
      slot_r[fill_bank_r].steps <= steps;
      slot_r[fill_bank_r].size <= 6'(block_pixels(block16) + DIM_W'(2 * FINE_MARGIN));
      slot_r[fill_bank_r].block_x <= block16 ? pos_t'({load_desc.bx, 4'b0000}) :
                                               pos_t'({load_desc.bx, 3'b000});
      slot_r[fill_bank_r].block_y <= block16 ? pos_t'({load_desc.by, 4'b0000}) :
                                               pos_t'({load_desc.by, 3'b000});
    end
  end

  // ===========================================================================
  // Candidate SADs
  // ===========================================================================

  logic  [1:0]                                     sad_valid;
  step_t [1:0]                                     sad_x;
  step_t [1:0]                                     sad_y;
  logic  [1:0][PLAIN_W-1:0]                        sad;
  logic  [1:0][   GRID-1:0][GRID-1:0][PLAIN_W-1:0] sad_table;

  vtnr_coarse_search u_search (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (search_start),
      .i_window       (window),
      .i_cur          (cur),
      .i_column_offset(column_offset),
      .i_row_offset   (row_offset),
      .i_steps        (steps),
      .i_wide         (!block16),
      .i_zero_mean    (zero_mean),
      .o_busy         (search_busy),
      .o_done         (search_done),
      .o_sad_valid    (sad_valid),
      .o_sad_x        (sad_x),
      .o_sad_y        (sad_y),
      .o_sad          (sad)
  );

  // ===========================================================================
  // Prediction and penalised winner
  // ===========================================================================

  vtnr_coarse_select u_select (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sad_valid  (sad_valid),
      .i_sad_x      (sad_x),
      .i_sad_y      (sad_y),
      .i_sad        (sad),
      .i_sad_bank   (engine_bank_r),
      .i_take       (search_start),
      .i_take_bank  (fill_bank_r),
      .i_ctx        (load_desc.ctx),
      .i_bx         (load_desc.bx),
      .i_by         (load_desc.by),
      .i_last_column(load_desc.row_last),
      .i_lost       (load_lost),
      .i_steps      (steps),
      .i_pen        (pen),
      .i_start      (loop_start),
      .i_start_bank (head_bank_r),
      .o_done       (select_done),
      .o_best_x     (best_x),
      .o_best_y     (best_y),
      .o_table      (sad_table)
  );

  // ===========================================================================
  // Sub-sample offset
  // ===========================================================================

  logic    offset_start;
  logic    offset_valid;
  offset_t offset_x;
  offset_t offset_y;

  vtnr_coarse_surface u_surface (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_table   (sad_table),
      .i_start   (offset_start),
      .i_bank    (head_bank_r),
      .i_best_x  (best_x),
      .i_best_y  (best_y),
      .i_steps   (head_slot.steps),
      .o_valid   (offset_valid),
      .o_offset_x(offset_x),
      .o_offset_y(offset_y)
  );

  // ===========================================================================
  // Result
  // ===========================================================================

  vtnr_coarse_result #(
      .OUT_DEPTH  (OUT_DEPTH),
      .FINE_MARGIN(FINE_MARGIN)
  ) u_result (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_search_valid  (slot_used_r[head_bank_r]),
      .i_search_done   (head_done),
      .i_search_desc   (head_slot.desc),
      .i_search_ref    (head_slot.has_ref),
      .i_search_lost   (head_slot.lost),
      .i_search_range  (head_slot.range),
      .i_search_size   (head_slot.size),
      .i_search_block_x(head_slot.block_x),
      .i_search_block_y(head_slot.block_y),
      .i_best_x        (best_x),
      .i_best_y        (best_y),
      .o_move          (result_move),
      .o_offset_start  (offset_start),
      .i_offset_valid  (offset_valid),
      .i_offset_x      (offset_x),
      .i_offset_y      (offset_y),
      .o_desc_valid    (o_desc_valid),
      .i_desc_ready    (i_desc_ready),
      .o_desc          (o_desc),
      .o_post_valid    (o_post_valid),
      .i_post_ready    (i_post_ready),
      .o_post          (o_post),
      .i_post_handle   (i_post_handle)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned TRACK = 16;

  typedef struct packed {
    logic [CTX_W-1:0]    ctx;
    logic [ROWSEQ_W-1:0] rowseq;
    logic [BX_W-1:0]     bx;
    logic [BY_W-1:0]     by;
  } track_t;

  track_t                        track_r       [TRACK];
  logic      [$clog2(TRACK)-1:0] track_wr_r;
  logic      [$clog2(TRACK)-1:0] track_rd_r;
  logic      [  $clog2(TRACK):0] track_count_r;
  track_t                        track_out;
  vec_comp_t                     result_steps;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_wr_r    <= '0;
      track_rd_r    <= '0;
      track_count_r <= '0;
    end else begin
      if (i_desc_valid && o_desc_ready) begin
        track_r[track_wr_r] <= '{i_desc.ctx, i_desc.rowseq, i_desc.bx, i_desc.by};
        track_wr_r          <= track_wr_r + 1'b1;
      end
      if (o_desc_valid && i_desc_ready) begin
        track_rd_r <= track_rd_r + 1'b1;
      end
      track_count_r <= track_count_r + ($clog2(
          TRACK
      ) + 1)'(i_desc_valid && o_desc_ready) - ($clog2(
          TRACK
      ) + 1)'(o_desc_valid && i_desc_ready);
    end
  end

  assign track_out    = '{o_desc.ctx, o_desc.rowseq, o_desc.bx, o_desc.by};
  assign result_steps = vec_comp_t'(head_slot.steps);

  a_desc_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid |-> (track_count_r != '0) && (track_out == track_r[track_rd_r]));
  a_desc_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_count_r <= ($clog2(
      TRACK
  ) + 1)'(IN_DEPTH + OUT_DEPTH + 4));
  a_coarse_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_move && head_slot.has_ref |-> (vec_comp_t'(best_x) >= -result_steps) &&
                                    (vec_comp_t'(best_x) <= result_steps) &&
                                    (vec_comp_t'(best_y) >= -result_steps) &&
                                    (vec_comp_t'(best_y) <= result_steps));
  a_search_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) search_start |-> !search_busy);
`endif

endmodule
