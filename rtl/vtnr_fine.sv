// =============================================================================
// vtnr_fine.sv : fine motion estimator against frame t-1
// =============================================================================

module vtnr_fine
  import vtnr_pkg::*;
  import vtnr_fine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t [NUM_CTX-1:0] i_ctx_table,

    // descriptors from the coarse estimator
    input  logic  i_desc_valid,
    output logic  o_desc_ready,
    input  desc_t i_desc,

    // descriptors to the composer, v1, SAD_0 and DEV set
    output logic  o_desc_valid,
    input  logic  i_desc_ready,
    output desc_t o_desc,

    // current block from the line buffer
    output logic                 o_lb_req_valid,
    input  logic                 i_lb_req_ready,
    output lb_req_t              o_lb_req,
    input  logic                 i_lb_rsp_valid,
    input  logic    [WORD_W-1:0] i_lb_rsp_data,

    // search window of frame t-1 from cache 0
    output logic       o_cache_req_valid,
    input  logic       i_cache_req_ready,
    output cache_req_t o_cache_req,
    input  logic       i_cache_rsp_valid,
    input  cache_rsp_t i_cache_rsp
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // ===========================================================================
  // Loader
  // ===========================================================================

  logic                      load_done;
  logic                      take;
  desc_t                     load_desc;
  logic                      load_has_ref;
  logic                      load_poison;
  search_cfg_t               load_search;
  logic        [ GRID_N-1:0] load_first_mask;
  window_t                   load_window;
  cur_block_t                load_current;
  logic signed [LEVEL_W-1:0] load_offset;

  vtnr_fine_load u_load (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx_table      (i_ctx_table),
      .i_desc_valid     (i_desc_valid),
      .o_desc_ready     (o_desc_ready),
      .i_desc           (i_desc),
      .o_done           (load_done),
      .i_take           (take),
      .o_desc           (load_desc),
      .o_has_ref        (load_has_ref),
      .o_poison         (load_poison),
      .o_search         (load_search),
      .o_first_mask     (load_first_mask),
      .o_window         (load_window),
      .o_current        (load_current),
      .o_offset         (load_offset),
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

  // ===========================================================================
  // Search
  // ===========================================================================

  logic             search_idle;
  logic             result_valid;
  vec_t             result_vec;
  logic [SAD_W-1:0] result_sad;

  vtnr_fine_search u_search (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (take && load_has_ref),
      .i_search      (load_search),
      .i_first_mask  (load_first_mask),
      .i_window      (load_window),
      .i_current     (load_current),
      .i_offset      (load_offset),
      .o_idle        (search_idle),
      .o_result_valid(result_valid),
      .o_result_vec  (result_vec),
      .o_result_sad  (result_sad)
  );

  // ===========================================================================
  // Block order
  // ===========================================================================

  // A block moves from the loader to the search stage, whose candidates are
  // being issued, then to the drain stage until its winner is known. Entry
  // to the search stage reserves a place in the output FIFO, so a winner
  // never waits.
  logic                    search_valid_r;
  desc_t                   search_desc_r;
  logic                    search_ref_r;
  logic                    search_poison_r;
  logic                    drain_valid_r;
  desc_t                   drain_desc_r;
  logic                    drain_ref_r;
  logic                    drain_poison_r;
  logic                    winner_valid_r;
  vec_t                    winner_vec_r;
  logic  [      SAD_W-1:0] winner_sad_r;
  logic  [OUT_COUNT_W-1:0] out_count;
  logic  [OUT_COUNT_W+1:0] in_flight;
  logic                    drain_leave;
  logic                    search_leave;

  assign in_flight    = (OUT_COUNT_W + 2)'(out_count) + (OUT_COUNT_W + 2)'(search_valid_r) +
                        (OUT_COUNT_W + 2)'(drain_valid_r);
  assign drain_leave = drain_valid_r && (!drain_ref_r || winner_valid_r);
  assign search_leave = search_valid_r && (!search_ref_r || search_idle) &&
                        (!drain_valid_r || drain_leave);
  assign take         = load_done && (!search_valid_r || search_leave) &&
                        (in_flight < (OUT_COUNT_W + 2)'(OUT_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_valid_r <= 1'b0;
      drain_valid_r  <= 1'b0;
    end else begin
      if (take) begin
        search_valid_r <= 1'b1;
      end else if (search_leave) begin
        search_valid_r <= 1'b0;
      end
      if (search_leave) begin
        drain_valid_r <= 1'b1;
      end else if (drain_leave) begin
        drain_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      search_desc_r   <= load_desc;
      search_ref_r    <= load_has_ref;
      search_poison_r <= load_poison;
    end
    if (search_leave) begin
      drain_desc_r   <= search_desc_r;
      drain_ref_r    <= search_ref_r;
      drain_poison_r <= search_poison_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      winner_valid_r <= 1'b0;
    end else if (result_valid) begin
      winner_valid_r <= 1'b1;
    end else if (drain_leave) begin
      winner_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_valid) begin
      winner_vec_r <= result_vec;
      winner_sad_r <= result_sad;
    end
  end

  // ===========================================================================
  // Failure flag and descriptor update
  // ===========================================================================

  logic  [NUM_CTX-1:0] failed_r;
  logic                frame_first;
  logic                failed_before;
  logic                failed_now;
  desc_t               done_desc;

  assign frame_first   = (drain_desc_r.bx == '0) && (drain_desc_r.by == '0);
  assign failed_before = !frame_first && failed_r[drain_desc_r.ctx];
  assign failed_now    = drain_ref_r && drain_poison_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_r <= '0;
    end else if (drain_leave) begin
      failed_r[drain_desc_r.ctx] <= failed_before || failed_now;
    end
  end

  always_comb begin
    done_desc              = drain_desc_r;
    done_desc.vec[0]       = drain_ref_r ? winner_vec_r : '0;
    done_desc.sad_valid[0] = drain_ref_r;
    if (drain_ref_r) begin
      done_desc.sad[0] = winner_sad_r;
    end
    done_desc.failed[0] = drain_desc_r.failed[0] || failed_before || failed_now;
    done_desc.v1_lost   = drain_desc_r.v1_lost || failed_now;
  end

  // ===========================================================================
  // Output FIFO
  // ===========================================================================

  logic out_ready;

  vtnr_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(drain_leave),
      .o_ready(out_ready),
      .i_data (done_desc),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_ready),
      .o_data (o_desc),
      .o_count(out_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_leave |-> out_ready);
  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(in_flight) <= OUT_DEPTH);
  a_winner_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_valid |-> !winner_valid_r || drain_leave);
  a_winner_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    winner_valid_r |-> drain_valid_r && drain_ref_r);
  a_offset_k1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && load_has_ref && (i_ctx_table[load_desc.ctx].cfg.angles < ANGLES_W'(2)) |->
      load_offset == '0);
  a_search_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && load_has_ref |-> search_idle);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      o_desc
  ));

  // The warp reads v1's source, floor(v1 / 4) to ceil(v1 / 4) + B - 1 from
  // the block, through the same handle, so it must lie inside the window
  // posted around the centre, from centre - 3 to centre + B + 2.
  typedef logic signed [VEC_W:0] reach_t;

  function automatic logic source_in_window(input vec_comp_t vector, input vec_comp_t centre);
    reach_t first;
    reach_t last;
    first = reach_t'(vector) >>> 2;
    last  = (reach_t'(vector) + reach_t'(3)) >>> 2;
    return (first >= reach_t'(centre) - reach_t'(FINE_MARGIN_LO)) &&
           (last <= reach_t'(centre) + reach_t'(FINE_MARGIN_HI + 1));
  endfunction

  a_source_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_leave && drain_ref_r |-> source_in_window(
      winner_vec_r.x, drain_desc_r.centre.x
  ) && source_in_window(
      winner_vec_r.y, drain_desc_r.centre.y
  ));

  // descriptors leave in the order they came, none lost and none added
  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);

  typedef struct packed {
    logic [CTX_W-1:0]    ctx;
    logic [ROWSEQ_W-1:0] rowseq;
    logic [BX_W-1:0]     bx;
  } order_key_t;

  order_key_t               order_r       [ORDER_DEPTH];
  order_key_t               in_key;
  order_key_t               out_key;
  logic       [ORDER_W-1:0] order_wr_r;
  logic       [ORDER_W-1:0] order_rd_r;
  logic       [  ORDER_W:0] order_count_r;
  logic                     order_push;
  logic                     order_pop;

  assign order_push = i_desc_valid && o_desc_ready;
  assign order_pop  = o_desc_valid && i_desc_ready;
  assign in_key     = '{ctx: i_desc.ctx, rowseq: i_desc.rowseq, bx: i_desc.bx};
  assign out_key    = '{ctx: o_desc.ctx, rowseq: o_desc.rowseq, bx: o_desc.bx};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_wr_r    <= '0;
      order_rd_r    <= '0;
      order_count_r <= '0;
    end else begin
      order_wr_r    <= order_wr_r + ORDER_W'(order_push);
      order_rd_r    <= order_rd_r + ORDER_W'(order_pop);
      order_count_r <= order_count_r + (ORDER_W + 1)'(order_push) - (ORDER_W + 1)'(order_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (order_push) begin
      order_r[order_wr_r] <= in_key;
    end
  end

  a_order_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(order_count_r) <= OUT_DEPTH + 1);
  a_order_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    order_pop |-> (order_count_r != '0) && (order_r[order_rd_r] == out_key));
`endif

endmodule
