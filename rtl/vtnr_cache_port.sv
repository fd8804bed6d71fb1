// =============================================================================
// vtnr_cache_port.sv : one read port of a reference tile cache
// =============================================================================

module vtnr_cache_port
  import vtnr_pkg::*;
#(
    parameter int unsigned REF = 0,
    localparam int unsigned TILE_ROW_W = $clog2(MAX_HEIGHT / TILE_LINES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t         [  NUM_CTX-1:0] i_ctx_table,
    input slot_commit_t [NUM_SLOTS-1:0] i_slot_commit,

    input  logic       i_req_valid,
    output logic       o_req_ready,
    input  cache_req_t i_req,

    // lookup stage, one tile per bank
    output logic                               o_look_valid,
    output logic [     CTX_W-1:0]              o_look_ctx,
    output logic [    SLOT_W-1:0]              o_look_slot,
    output logic [TILE_ROW_W-1:0]              o_look_tile_row,
    output logic [      BY_W-1:0]              o_look_block_row,
    output logic [           1:0][STRIP_W-1:0] o_look_strip,
    output logic [           1:0]              o_look_need,
    output logic [           2:0]              o_look_line,
    input  logic                               i_grant,
    input  logic [           1:0]              i_tile_poison,
    input  logic [           1:0][ WORD_W-1:0] i_bank_rdata,

    output logic       o_rsp_valid,
    output cache_rsp_t o_rsp
);

  localparam int unsigned POS_W = DIM_W + 2;
  localparam int unsigned IDX_W = 5;
  localparam int unsigned OFF_W = 7;
  localparam int unsigned LIM_W = 6;

  typedef logic signed [POS_W-1:0] pos_t;

  // ===========================================================================
  // Request skid
  // ===========================================================================

  logic             head_valid;
  logic             head_pop;
  cache_req_t       head;

  /* verilator lint_off UNUSEDSIGNAL */
  // flow control uses the ready output
  logic       [1:0] head_count;
  /* verilator lint_on UNUSEDSIGNAL */

  vtnr_fifo #(
      .WIDTH($bits(cache_req_t)),
      .DEPTH(2)
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_req_valid),
      .o_ready(o_req_ready),
      .i_data (i_req),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(head_count)
  );

  // ===========================================================================
  // Clamping and tile selection
  // ===========================================================================

  function automatic logic [DIM_W-1:0] clamp_pos(input pos_t value, input pos_t limit);
    logic [DIM_W-1:0] clamped;
    if (value < 0) begin
      clamped = '0;
    end else if (value > limit) begin
      clamped = DIM_W'(limit);
    end else begin
      clamped = DIM_W'(value);
    end
    return clamped;
  endfunction

  logic                         head_ctx_valid;
  logic                         head_ref_avail;
  logic                         head_block16;
  logic        [    SLOT_W-1:0] head_slot;
  pos_t                         x_max;
  pos_t                         y_max;
  logic        [     DIM_W-1:0] x_lo;
  logic        [     DIM_W-1:0] x_hi;
  logic        [     DIM_W-1:0] y_clamped;
  logic        [   STRIP_W-1:0] strip_lo;
  logic        [   STRIP_W-1:0] strip_hi;
  pos_t                         strip_origin;
  pos_t                         offset_full;
  pos_t                         limit_full;
  logic signed [     OFF_W-1:0] offset_sat;
  logic        [     LIM_W-1:0] limit_sat;
  logic        [TILE_ROW_W-1:0] tile_row;
  logic        [      BY_W-1:0] block_row;

  assign head_ctx_valid = i_ctx_table[head.ctx].valid;
  assign head_ref_avail = i_ctx_table[head.ctx].ref_avail[REF];
  assign head_block16   = i_ctx_table[head.ctx].cfg.block16;
  assign head_slot      = i_ctx_table[head.ctx].ref_slot[REF];
  assign x_max          = pos_t'(i_ctx_table[head.ctx].cfg.width) - pos_t'(1);
  assign y_max          = pos_t'(i_ctx_table[head.ctx].cfg.height) - pos_t'(1);
  assign x_lo           = clamp_pos(head.x, x_max);
  assign x_hi           = clamp_pos(head.x + pos_t'(SEG_PIXELS - 1), x_max);
  assign y_clamped      = clamp_pos(head.y, y_max);
  assign strip_lo       = STRIP_W'(x_lo >> 4);
  assign strip_hi       = STRIP_W'(x_hi >> 4);
  assign strip_origin   = pos_t'({strip_lo, 4'b0000});
  assign offset_full    = head.x - strip_origin;
  assign limit_full     = x_max - strip_origin;
  assign tile_row       = TILE_ROW_W'(y_clamped >> 3);
  assign block_row      = head_block16 ? BY_W'(tile_row >> 1) : BY_W'(tile_row);

  // Column offsets are saturated to a few bits because only their order
  // against 0 and the right edge matters for the 17 columns of one read.
  always_comb begin
    if (offset_full < -pos_t'(32)) begin
      offset_sat = -OFF_W'(32);
    end else if (offset_full > pos_t'(48)) begin
      offset_sat = OFF_W'(48);
    end else begin
      offset_sat = OFF_W'(offset_full);
    end
    limit_sat = (limit_full > pos_t'(47)) ? LIM_W'(47) : LIM_W'(limit_full);
  end

  // ===========================================================================
  // Lookup stage
  // ===========================================================================

  logic                                      look_valid_r;
  logic        [     CTX_W-1:0]              look_ctx_r;
  logic        [    SLOT_W-1:0]              look_slot_r;
  logic        [TILE_ROW_W-1:0]              look_tile_row_r;
  logic        [      BY_W-1:0]              look_block_row_r;
  logic        [           1:0][STRIP_W-1:0] look_strip_r;
  logic        [           1:0]              look_need_r;
  logic        [           2:0]              look_line_r;
  logic                                      look_lo_odd_r;
  logic                                      look_line_outside_r;
  logic signed [     OFF_W-1:0]              look_offset_r;
  logic        [     LIM_W-1:0]              look_limit_r;

  assign head_pop = head_valid && (!look_valid_r || i_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r <= 1'b0;
    end else if (head_pop) begin
      look_valid_r <= 1'b1;
    end else if (i_grant) begin
      look_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_pop) begin
      look_ctx_r          <= head.ctx;
      look_slot_r         <= head_slot;
      look_tile_row_r     <= tile_row;
      look_block_row_r    <= block_row;
      look_strip_r[0]     <= strip_lo[0] ? strip_hi : strip_lo;
      look_strip_r[1]     <= strip_lo[0] ? strip_lo : strip_hi;
      look_need_r[0]      <= !strip_lo[0] || (strip_hi != strip_lo);
      look_need_r[1]      <= strip_lo[0] || (strip_hi != strip_lo);
      look_line_r         <= y_clamped[2:0];
      look_lo_odd_r       <= strip_lo[0];
      look_line_outside_r <= (head.y < 0) || (head.y > y_max);
      look_offset_r       <= offset_sat;
      look_limit_r        <= limit_sat;
    end
  end

  assign o_look_valid     = look_valid_r;
  assign o_look_ctx       = look_ctx_r;
  assign o_look_slot      = look_slot_r;
  assign o_look_tile_row  = look_tile_row_r;
  assign o_look_block_row = look_block_row_r;
  assign o_look_strip     = look_strip_r;
  assign o_look_need      = look_need_r;
  assign o_look_line      = look_line_r;

  // per-column source index and outside flag
  logic [SEG_PIXELS-1:0][IDX_W-1:0] col_index;
  logic [SEG_PIXELS-1:0]            col_outside;

  always_comb begin
    for (int i = 0; i < SEG_PIXELS; i++) begin
      logic signed [OFF_W:0] column;
      column = (OFF_W + 1)'(look_offset_r) + (OFF_W + 1)'(i);
      col_outside[i] = (column < 0) || (column > $signed({2'b00, look_limit_r}));
      if (column < 0) begin
        col_index[i] = '0;
      end else if (column > $signed({2'b00, look_limit_r})) begin
        col_index[i] = IDX_W'(look_limit_r);
      end else begin
        col_index[i] = IDX_W'(column);
      end
    end
  end

  // failed-slot poison is read live so that a re-read gives the same answer
  logic       fail_poison;
  logic [1:0] bank_poison;

  logic            look_failed;
  logic [BY_W-1:0] look_fail_row;

  assign look_failed    = slot_commit_of(i_slot_commit, look_slot_r).failed;
  assign look_fail_row  = slot_commit_of(i_slot_commit, look_slot_r).fail_row;
  assign fail_poison    = look_failed && (look_block_row_r >= look_fail_row);
  assign bank_poison[0] = i_tile_poison[0] || fail_poison;
  assign bank_poison[1] = i_tile_poison[1] || fail_poison;

  // ===========================================================================
  // Data select stage
  // ===========================================================================

  logic                             sel_valid_r;
  logic [SEG_PIXELS-1:0][IDX_W-1:0] sel_index_r;
  logic [SEG_PIXELS-1:0]            sel_outside_r;
  logic                             sel_line_outside_r;
  logic                             sel_lo_odd_r;
  logic                             sel_poison_lo_r;
  logic                             sel_poison_hi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
    end else begin
      sel_valid_r <= i_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grant) begin
      sel_index_r        <= col_index;
      sel_outside_r      <= col_outside;
      sel_line_outside_r <= look_line_outside_r;
      sel_lo_odd_r       <= look_lo_odd_r;
      sel_poison_lo_r    <= look_lo_odd_r ? bank_poison[1] : bank_poison[0];
      sel_poison_hi_r    <= look_lo_odd_r ? bank_poison[0] : bank_poison[1];
    end
  end

  logic       [2*STRIP_PIXELS-1:0][PIXEL_W-1:0] pair_pixels;
  cache_rsp_t                                   rsp_nxt;

  assign pair_pixels = sel_lo_odd_r ? {i_bank_rdata[0], i_bank_rdata[1]}
                                    : {i_bank_rdata[1], i_bank_rdata[0]};

  always_comb begin
    rsp_nxt.outside      = sel_outside_r;
    rsp_nxt.line_outside = sel_line_outside_r;
    for (int i = 0; i < SEG_PIXELS; i++) begin
      rsp_nxt.pixels[i] = pair_pixels[sel_index_r[i]];
      rsp_nxt.poison[i] = sel_index_r[i][IDX_W-1] ? sel_poison_hi_r : sel_poison_lo_r;
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================

  logic       rsp_valid_r;
  cache_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= sel_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_valid_r) begin
      rsp_r <= rsp_nxt;
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp       = rsp_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // every accepted read is answered once, in order, from one pipeline
  logic [2:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + 3'(i_req_valid && o_req_ready) - 3'(rsp_valid_r);
    end
  end

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid_r |-> outstanding_r != '0);
  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= 3'd5);
  a_rsp_accounting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_valid_r |-> (32'(outstanding_r) ==
                     32'(head_count) + 32'(look_valid_r) + 32'(sel_valid_r) + 1));
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> look_valid_r);
  a_ref_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_pop |-> head_ctx_valid && head_ref_avail);
  a_strips_adjacent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_pop |-> (strip_hi == strip_lo) || (strip_hi == strip_lo + 1'b1));
  a_index_in_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant |-> (look_need_r[0] && look_need_r[1]) || !col_index[SEG_PIXELS-1][IDX_W-1]);
`endif

endmodule
