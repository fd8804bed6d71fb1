// =============================================================================
// vtnr_composer_load.sv : composer current block and window loads
// =============================================================================

module vtnr_composer_load
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t [NUM_CTX-1:0] i_ctx_table,

    // blocks from the front FIFO
    input  logic                 i_item_valid,
    output logic                 o_item_ready,
    input  desc_t                i_item_desc,
    input  vec_t  [NUM_REFS-2:0] i_item_pred,

    // slots handed to the engine, in order
    output logic      [         1:0]              o_slot_ready,
    input  logic                                  i_slot_free,
    output desc_t                                 o_slot_desc,
    output logic                                  o_slot_bypass,
    output logic      [         2:0]              o_slot_refs,     // references refined, 0 to 3
    output vec_t      [NUM_REFS-2:0]              o_slot_pred,
    output logic      [NUM_REFS-2:0]              o_slot_poison,
    output vec_comp_t [NUM_REFS-2:0]              o_slot_low_x,    // window origin, block relative
    output vec_comp_t [NUM_REFS-2:0]              o_slot_low_y,
    output logic                                  o_slot_block16,
    output logic      [ RANGE_W-1:0]              o_slot_range,
    output logic      [NUM_REFS-2:0][LEVEL_W-1:0] o_slot_offset,   // signed, zero with K = 1
    input  logic                                  i_slot_sel,      // slot whose fields are shown

    // buffer writes
    output logic o_cur_wr,
    output logic o_cur_slot,
    output logic [3:0] o_cur_line,
    output logic [STRIP_PIXELS-1:0][PIXEL_W-1:0] o_cur_data,
    output logic [NUM_REFS-2:0] o_window_wr,
    output logic o_window_slot,
    output logic [NUM_REFS-2:0][4:0] o_window_line,
    output logic [NUM_REFS-2:0] o_window_part,  // 1: column 17 only
    output logic [NUM_REFS-2:0][SEG_PIXELS-1:0][PIXEL_W-1:0] o_window_data,

    // current block from the line buffer
    output logic                 o_lb_req_valid,
    input  logic                 i_lb_req_ready,
    output lb_req_t              o_lb_req,
    input  logic                 i_lb_rsp_valid,
    input  logic    [WORD_W-1:0] i_lb_rsp_data,

    // windows from caches 1 to 3
    output logic       [NUM_REFS-2:0] o_cache_req_valid,
    input  logic       [NUM_REFS-2:0] i_cache_req_ready,
    output cache_req_t [NUM_REFS-2:0] o_cache_req,
    input  logic       [NUM_REFS-2:0] i_cache_rsp_valid,
    input  cache_rsp_t [NUM_REFS-2:0] i_cache_rsp
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int unsigned REFINED = NUM_REFS - 1;
  localparam int unsigned WIDE_W = VEC_W + 3;
  localparam int unsigned LINE_W = 5;  // window lines, up to 18
  localparam int unsigned SUM_LANE_W = PIXEL_W + $clog2(MAX_BLOCK);
  localparam int unsigned LEVEL_SUM_W = SUM_W + 2;  // Sw - Sb + B^2 / 2, signed

  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETUP,
    ST_LOAD
  } state_e;

  typedef struct packed {
    desc_t                           desc;
    logic                            bypass;
    logic [2:0]                      refs;
    vec_t [REFINED-1:0]              pred;
    logic [REFINED-1:0]              poison;
    vec_comp_t [REFINED-1:0]         low_x;
    vec_comp_t [REFINED-1:0]         low_y;
    logic                            block16;
    logic [RANGE_W-1:0]              range;
    logic [REFINED-1:0][LEVEL_W-1:0] offset;
  } slot_info_t;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  state_e                                     state_r;
  logic                                       load_slot_r;
  logic       [          1:0]                 full_r;
  slot_info_t [          1:0]                 info_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // the loader reads the block size and reference count of a context
  ctx_t                                       ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       start;
  logic                                       done;

  // block being loaded
  desc_t                                      desc_r;
  logic                                       bypass_r;
  logic       [          2:0]                 refs_r;
  logic                                       block16_r;
  logic                                       compensate_r;
  vec_t       [  REFINED-1:0]                 pred_r;
  pos_t                                       origin_x_r;
  pos_t                                       origin_y_r;
  vec_comp_t  [  REFINED-1:0]                 low_x;
  vec_comp_t  [  REFINED-1:0]                 low_y;
  logic       [  REFINED-1:0][    LINE_W-1:0] window_lines;
  logic       [  REFINED-1:0]                 window_wide;
  logic       [  REFINED-1:0][SEG_PIXELS-1:0] first_mask;  // window columns of the first read
  logic       [  REFINED-1:0]                 central_x;  // first column of the central block
  logic       [  REFINED-1:0]                 central_y;  // first line of the central block

  // line-buffer reads
  logic       [          4:0]                 lb_req_line_r;
  logic       [          4:0]                 lb_rsp_line_r;
  logic       [          4:0]                 lb_last_line_r;
  logic       [LB_LINE_W-1:0]                 lb_line;
  logic       [          6:0]                 lb_line_sum;
  logic                                       lb_done;

  // cache reads
  logic       [  REFINED-1:0][    LINE_W-1:0] req_line_r;
  logic       [  REFINED-1:0]                 req_part_r;
  logic       [  REFINED-1:0][    LINE_W-1:0] rsp_line_r;
  logic       [  REFINED-1:0]                 rsp_part_r;
  logic       [  REFINED-1:0]                 poison_r;
  logic       [  REFINED-1:0]                 ref_done;
  logic       [  REFINED-1:0]                 req_take;

  // level offsets
  logic       [  REFINED-1:0]                 level_busy;
  logic       [  REFINED-1:0][   LEVEL_W-1:0] offset;  // signed

  // ===========================================================================
  // Sequence
  // ===========================================================================

  assign ctx = i_ctx_table[i_item_desc.ctx];
  assign start = (state_r == ST_IDLE) && i_item_valid && !full_r[load_slot_r];
  assign o_item_ready = start;
  assign done = (state_r == ST_LOAD) && lb_done && (ref_done == '1) && (level_busy == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE:  state_r <= start ? ST_SETUP : ST_IDLE;
        ST_SETUP: state_r <= ST_LOAD;
        default:  state_r <= done ? ST_IDLE : ST_LOAD;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_slot_r <= 1'b0;
      full_r      <= '0;
    end else begin
      if (done) begin
        load_slot_r         <= !load_slot_r;
        full_r[load_slot_r] <= 1'b1;
      end
      if (i_slot_free) begin
        full_r[i_slot_sel] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      desc_r <= i_item_desc;
      bypass_r <= ctx.num_refs < 3'd2;
      refs_r <= (ctx.num_refs < 3'd2) ? 3'd0 : ctx.num_refs - 3'd1;
      block16_r <= ctx.cfg.block16;
      compensate_r <= ctx.cfg.angles >= ANGLES_W'(2);
      origin_x_r <= ctx.cfg.block16 ? pos_t'({i_item_desc.bx, 4'b0000})
                                    : pos_t'({i_item_desc.bx, 3'b000});
      origin_y_r <= ctx.cfg.block16 ? pos_t'({i_item_desc.by, 4'b0000})
                                    : pos_t'({i_item_desc.by, 3'b000});
      pred_r <= i_item_pred;
    end
  end

  // ===========================================================================
  // Windows
  // ===========================================================================

  always_comb begin
    logic signed [VEC_W-1:0] high_x;
    logic signed [VEC_W-1:0] high_y;
    for (int index = 0; index < REFINED; index++) begin
      low_x[index] = VEC_W'((wide_t'(pred_r[index].x) - wide_t'(1)) >>> 2);
      low_y[index] = VEC_W'((wide_t'(pred_r[index].y) - wide_t'(1)) >>> 2);
      high_x = VEC_W'((wide_t'(pred_r[index].x) + wide_t'(1)) >>> 2);
      high_y = VEC_W'((wide_t'(pred_r[index].y) + wide_t'(1)) >>> 2);
      window_lines[index] = LINE_W'(high_y - low_y[index]) + (block16_r ? LINE_W'(17) : LINE_W'(9));
      window_wide[index] = block16_r && (high_x != low_x[index]);
      central_x[index] = high_x != low_x[index];
      central_y[index] = high_y != low_y[index];
      if (block16_r) begin
        first_mask[index] = '1;
      end else if (high_x != low_x[index]) begin
        first_mask[index] = SEG_PIXELS'(10'h3FF);
      end else begin
        first_mask[index] = SEG_PIXELS'(9'h1FF);
      end
    end
  end

  // ===========================================================================
  // Line-buffer reads
  // ===========================================================================

  // Lines below the frame are not written, so line H-1 stands in for them.
  always_ff @(posedge i_clk) begin
    pos_t rows_left;
    if (state_r == ST_SETUP) begin
      rows_left = pos_t'(i_ctx_table[desc_r.ctx].cfg.height) - origin_y_r;
      if (rows_left >= pos_t'(block_pixels(block16_r))) begin
        lb_last_line_r <= block16_r ? 5'd15 : 5'd7;
      end else begin
        lb_last_line_r <= 5'(rows_left - pos_t'(1));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_req_line_r <= '0;
      lb_rsp_line_r <= '0;
    end else if (state_r == ST_SETUP) begin
      lb_req_line_r <= '0;
      lb_rsp_line_r <= '0;
    end else begin
      if (o_lb_req_valid && i_lb_req_ready) begin
        lb_req_line_r <= lb_req_line_r + 1'b1;
      end
      if (i_lb_rsp_valid) begin
        lb_rsp_line_r <= lb_rsp_line_r + 1'b1;
      end
    end
  end

  assign lb_line_sum = 7'(desc_r.lb_line)
                     + 7'((lb_req_line_r > lb_last_line_r) ? lb_last_line_r : lb_req_line_r);
  assign lb_line     = (lb_line_sum >= 7'(LB_LINES)) ? LB_LINE_W'(lb_line_sum - 7'(LB_LINES))
                                                     : LB_LINE_W'(lb_line_sum);

  assign o_lb_req_valid = (state_r == ST_LOAD) && !bypass_r
                       && (lb_req_line_r < (block16_r ? 5'd16 : 5'd8));
  assign o_lb_req.write = 1'b0;
  assign o_lb_req.line = lb_line;
  assign o_lb_req.word = block16_r ? LB_WORD_W'(desc_r.bx) : LB_WORD_W'(desc_r.bx >> 1);
  assign o_lb_req.wdata = '0;
  assign lb_done = bypass_r || (lb_rsp_line_r == (block16_r ? 5'd16 : 5'd8));

  assign o_cur_wr = i_lb_rsp_valid;
  assign o_cur_slot = load_slot_r;
  assign o_cur_line = 4'(lb_rsp_line_r);

  always_comb begin
    o_cur_data = i_lb_rsp_data;
    if (!block16_r && desc_r.bx[0]) begin
      o_cur_data = WORD_W'(i_lb_rsp_data >> (WORD_W / 2));
    end
  end

  // ===========================================================================
  // Cache reads
  // ===========================================================================

  for (genvar index = 0; index < REFINED; index++) begin : g_ref
    logic active;
    assign active = (state_r == ST_LOAD) && (3'(index) < refs_r);

    assign o_cache_req_valid[index] = active && (req_line_r[index] < window_lines[index]);
    assign o_cache_req[index].handle = desc_r.handle[index+1];
    assign o_cache_req[index].ctx = desc_r.ctx;
    assign o_cache_req[index].x     = origin_x_r + pos_t'(low_x[index])
                                    + (req_part_r[index] ? pos_t'(SEG_PIXELS) : pos_t'(0));
    assign o_cache_req[index].y = origin_y_r + pos_t'(low_y[index]) + pos_t'(req_line_r[index]);
    assign req_take[index] = o_cache_req_valid[index] && i_cache_req_ready[index];
    assign ref_done[index] = !active || (rsp_line_r[index] == window_lines[index]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        req_line_r[index] <= '0;
        req_part_r[index] <= 1'b0;
        rsp_line_r[index] <= '0;
        rsp_part_r[index] <= 1'b0;
        poison_r[index]   <= 1'b0;
      end else if (state_r == ST_SETUP) begin
        req_line_r[index] <= '0;
        req_part_r[index] <= 1'b0;
        rsp_line_r[index] <= '0;
        rsp_part_r[index] <= 1'b0;
        poison_r[index]   <= 1'b0;
      end else begin
        if (req_take[index]) begin
          if (window_wide[index] && !req_part_r[index]) begin
            req_part_r[index] <= 1'b1;
          end else begin
            req_part_r[index] <= 1'b0;
            req_line_r[index] <= req_line_r[index] + 1'b1;
          end
        end
        if (i_cache_rsp_valid[index]) begin
          if (window_wide[index] && !rsp_part_r[index]) begin
            rsp_part_r[index] <= 1'b1;
          end else begin
            rsp_part_r[index] <= 1'b0;
            rsp_line_r[index] <= rsp_line_r[index] + 1'b1;
          end
          if (rsp_part_r[index]) begin
            poison_r[index] <= poison_r[index] || i_cache_rsp[index].poison[0];
          end else begin
            poison_r[index] <= poison_r[index]
                            || ((i_cache_rsp[index].poison & first_mask[index]) != '0);
          end
        end
      end
    end

    // Level offset. The central B x B samples start at window line and
    // column floor((p + 1) / 4) - floor((p - 1) / 4), and come with the
    // first read of a line. The sum starts from B^2 / 2 - Sb at setup.
    logic                                       central_line;
    logic                                       lane_valid_r;
    logic        [  MAX_BLOCK-1:0][PIXEL_W-1:0] lane_r;
    logic                                       lane_sum_valid_r;
    logic        [ SUM_LANE_W-1:0]              lane_sum_r;
    logic signed [LEVEL_SUM_W-1:0]              level_sum_r;

    assign central_line = !rsp_part_r[index] && (rsp_line_r[index] >= LINE_W'(central_y[index])) &&
                          (rsp_line_r[index] < LINE_W'(central_y[index]) +
                                               (block16_r ? LINE_W'(16) : LINE_W'(8)));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_valid_r     <= 1'b0;
        lane_sum_valid_r <= 1'b0;
      end else begin
        lane_valid_r     <= i_cache_rsp_valid[index] && central_line;
        lane_sum_valid_r <= lane_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_cache_rsp_valid[index]) begin
        for (int lane = 0; lane < MAX_BLOCK; lane++) begin
          if (block16_r || (lane < MAX_BLOCK / 2)) begin
            lane_r[lane] <= central_x[index] ? i_cache_rsp[index].pixels[lane+1]
                                             : i_cache_rsp[index].pixels[lane];
          end else begin
            lane_r[lane] <= '0;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      logic [SUM_LANE_W-1:0] sum;
      if (lane_valid_r) begin
        sum = '0;
        for (int lane = 0; lane < MAX_BLOCK; lane++) begin
          sum = sum + SUM_LANE_W'(lane_r[lane]);
        end
        lane_sum_r <= sum;
      end
    end

    always_ff @(posedge i_clk) begin
      if (state_r == ST_SETUP) begin
        level_sum_r <= (block16_r ? LEVEL_SUM_W'(128) : LEVEL_SUM_W'(32)) -
                       LEVEL_SUM_W'(desc_r.block_sum);
      end else if (lane_sum_valid_r) begin
        level_sum_r <= level_sum_r + LEVEL_SUM_W'(lane_sum_r);
      end
    end

    assign level_busy[index] = lane_valid_r || lane_sum_valid_r;

    always_comb begin
      offset[index] = '0;
      if (compensate_r && (3'(index) < refs_r)) begin
        offset[index] = block16_r ? LEVEL_W'(level_sum_r >>> 8) : LEVEL_W'(level_sum_r >>> 6);
      end
    end

    assign o_window_wr[index]   = i_cache_rsp_valid[index];
    assign o_window_line[index] = rsp_line_r[index];
    assign o_window_part[index] = rsp_part_r[index];
    assign o_window_data[index] = i_cache_rsp[index].pixels;
  end

  assign o_window_slot = load_slot_r;

  // ===========================================================================
  // Slots
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (done) begin
      info_r[load_slot_r].desc    <= desc_r;
      info_r[load_slot_r].bypass  <= bypass_r;
      info_r[load_slot_r].refs    <= refs_r;
      info_r[load_slot_r].pred    <= pred_r;
      info_r[load_slot_r].poison  <= poison_r;
      info_r[load_slot_r].low_x   <= low_x;
      info_r[load_slot_r].low_y   <= low_y;
      info_r[load_slot_r].block16 <= block16_r;
      info_r[load_slot_r].range   <= i_ctx_table[desc_r.ctx].cfg.search_range;
      info_r[load_slot_r].offset  <= offset;
    end
  end

  assign o_slot_ready   = full_r;
  assign o_slot_desc    = info_r[i_slot_sel].desc;
  assign o_slot_bypass  = info_r[i_slot_sel].bypass;
  assign o_slot_refs    = info_r[i_slot_sel].refs;
  assign o_slot_pred    = info_r[i_slot_sel].pred;
  assign o_slot_poison  = info_r[i_slot_sel].poison;
  assign o_slot_low_x   = info_r[i_slot_sel].low_x;
  assign o_slot_low_y   = info_r[i_slot_sel].low_y;
  assign o_slot_block16 = info_r[i_slot_sel].block16;
  assign o_slot_range   = info_r[i_slot_sel].range;
  assign o_slot_offset  = info_r[i_slot_sel].offset;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  wide_t limit;
  assign limit = wide_t'({ctx.cfg.search_range, 2'b00});

  a_lb_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_req_valid && !i_lb_req_ready |=> o_lb_req_valid && $stable(
      o_lb_req
  ));
  a_lb_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lb_rsp_valid |-> (state_r == ST_LOAD) && (lb_rsp_line_r < lb_req_line_r));
  for (genvar index = 0; index < REFINED; index++) begin : g_ref_check
    a_cache_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cache_req_valid[index] && !i_cache_req_ready[index] |=>
        o_cache_req_valid[index] && $stable(
        o_cache_req[index]
    ));
    a_read_posted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cache_req_valid[index] |-> desc_r.posted[index+1]);
    a_pred_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start && (3'(index) + 3'd2 <= ctx.num_refs) |->
        (wide_t'(i_item_pred[index].x) <= limit) && (wide_t'(i_item_pred[index].x) >= -limit)
        && (wide_t'(i_item_pred[index].y) <= limit) && (wide_t'(i_item_pred[index].y) >= -limit));
    a_cache_rsp_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cache_rsp_valid[index] |-> (state_r == ST_LOAD)
        && ((rsp_line_r[index] < req_line_r[index])
            || ((rsp_line_r[index] == req_line_r[index])
                && (rsp_part_r[index] < req_part_r[index]))));
  end
  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_free |-> full_r[i_slot_sel]);
  a_refs_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start && (ctx.num_refs >= 3'd2) |->
      (i_item_desc.posted[NUM_REFS-1:1] == ctx.ref_avail[NUM_REFS-1:1]));

  // offsets are zero with K = 1 and lie within the sample range
  localparam logic signed [LEVEL_W-1:0] LEVEL_MAX = LEVEL_W'((1 << PIXEL_W) - 1);

  for (genvar index = 0; index < REFINED; index++) begin : g_offset_check
    a_offset_k1 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done && !compensate_r |-> offset[index] == '0);
    a_offset_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) done |-> ($signed(
        offset[index]
    ) >= -LEVEL_MAX) && ($signed(
        offset[index]
    ) <= LEVEL_MAX));
  end
  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_check
    a_offset_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      full_r[slot] && !(i_slot_free && (i_slot_sel == 1'(slot))) |=> $stable(
        info_r[slot].offset
    ));
  end
`endif

endmodule
