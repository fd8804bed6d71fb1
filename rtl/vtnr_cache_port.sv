// =============================================================================
// vtnr_cache_port.sv : one read port of a reference tile cache
// =============================================================================

module vtnr_cache_port
  import vtnr_pkg::*;
  import vtnr_cache_pkg::*;
#(
    parameter  int unsigned REF          = 0,
    parameter  int unsigned TILES        = CACHE_TILES,
    parameter  int unsigned HANDLES      = NUM_HANDLES,
    localparam int unsigned BANK_SLOTS   = TILES / CACHE_BANKS,
    localparam int unsigned INDEX_W      = $clog2(BANK_SLOTS),
    localparam int unsigned HANDLE_IDX_W = $clog2(HANDLES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t         [  NUM_CTX-1:0] i_ctx_table,
    input slot_commit_t [NUM_SLOTS-1:0] i_slot_commit,

    input  logic       i_req_valid,
    output logic       o_req_ready,
    input  cache_req_t i_req,

    // window lookup
    output logic    [HANDLE_IDX_W-1:0]                              o_look_handle,
    input  logic                                                    i_look_walked,
    input  window_t                                                 i_look_window,
    input  logic    [    WIN_ROWS-1:0][WIN_STRIPS-1:0][INDEX_W-1:0] i_look_index,

    // bank read, one tile per bank
    output logic                                       o_read_valid,
    output logic        [CACHE_BANKS-1:0]              o_read_need,
    output logic        [CACHE_BANKS-1:0][INDEX_W-1:0] o_read_index,
    output logic        [     LINE_W-1:0]              o_read_line,
    input  tile_state_e [CACHE_BANKS-1:0]              i_tile_state,
    input  logic        [CACHE_BANKS-1:0]              i_tile_poison,
    input  logic                                       i_grant,
    input  logic        [CACHE_BANKS-1:0][ WORD_W-1:0] i_bank_rdata,

    output logic       o_rsp_valid,
    output cache_rsp_t o_rsp
);

  localparam int unsigned BANKS = CACHE_BANKS;
  localparam int unsigned IDX_W = 5;
  localparam int unsigned OFF_W = 7;
  localparam int unsigned LIM_W = 6;
  localparam int unsigned STRIP_SEL = 2 ** WIN_STRIP_W;

  // ===========================================================================
  // Request skid
  // ===========================================================================

  logic             head_valid;
  logic             head_pop;
  cache_req_t       head;
  logic       [1:0] head_count;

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
  // Clamp stage
  // ===========================================================================

  logic                         head_ctx_valid;
  logic                         head_ref_avail;
  logic                         head_block16;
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

  assign head_ctx_valid = i_ctx_table[head.ctx].valid;
  assign head_ref_avail = i_ctx_table[head.ctx].ref_avail[REF];
  assign head_block16   = i_ctx_table[head.ctx].cfg.block16;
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

  logic                           clamp_valid_r;
  logic        [HANDLE_IDX_W-1:0] clamp_handle_r;
  logic        [      SLOT_W-1:0] clamp_slot_r;
  logic        [  TILE_ROW_W-1:0] clamp_tile_row_r;
  logic        [        BY_W-1:0] clamp_block_row_r;
  logic        [     STRIP_W-1:0] clamp_strip_lo_r;
  logic        [     STRIP_W-1:0] clamp_strip_hi_r;
  logic        [      LINE_W-1:0] clamp_line_r;
  logic                           clamp_line_outside_r;
  logic signed [       OFF_W-1:0] clamp_offset_r;
  logic        [       LIM_W-1:0] clamp_limit_r;
  logic                           clamp_move;
  logic                           tile_valid_r;

  assign head_pop = head_valid && (!clamp_valid_r || clamp_move);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clamp_valid_r <= 1'b0;
    end else if (head_pop) begin
      clamp_valid_r <= 1'b1;
    end else if (clamp_move) begin
      clamp_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_pop) begin
      clamp_handle_r       <= HANDLE_IDX_W'(head.handle);
      clamp_slot_r         <= i_ctx_table[head.ctx].ref_slot[REF];
      clamp_tile_row_r     <= tile_row;
      clamp_block_row_r    <= head_block16 ? BY_W'(tile_row >> 1) : BY_W'(tile_row);
      clamp_strip_lo_r     <= strip_lo;
      clamp_strip_hi_r     <= strip_hi;
      clamp_line_r         <= y_clamped[LINE_W-1:0];
      clamp_line_outside_r <= (head.y < 0) || (head.y > y_max);
      clamp_offset_r       <= offset_sat;
      clamp_limit_r        <= limit_sat;
    end
  end

  // ===========================================================================
  // Tile stage
  // ===========================================================================

  logic [   STRIP_W-1:0]              lo_offset;
  logic [   STRIP_W-1:0]              hi_offset;
  logic [TILE_ROW_W-1:0]              row_offset;
  logic                               lo_in;
  logic                               hi_in;
  logic                               row_in;
  logic                               lo_bank;
  logic [   INDEX_W-1:0]              lo_index;
  logic [   INDEX_W-1:0]              hi_index;

  logic [ STRIP_SEL-1:0][INDEX_W-1:0] row_index;

  assign o_look_handle = clamp_handle_r;
  assign clamp_move    = clamp_valid_r && i_look_walked && (!tile_valid_r || i_grant);

  // Strips past the window read nothing, and their pixels carry no poison.
  always_comb begin
    lo_offset = clamp_strip_lo_r - i_look_window.first_strip;
    hi_offset = clamp_strip_hi_r - i_look_window.first_strip;
    row_offset = clamp_tile_row_r - i_look_window.first_row;
    lo_in = lo_offset <= STRIP_W'(i_look_window.last_strip);
    hi_in      = (clamp_strip_hi_r != clamp_strip_lo_r) &&
                 (hi_offset <= STRIP_W'(i_look_window.last_strip));
    row_in = row_offset <= TILE_ROW_W'(i_look_window.last_row);
    row_index = '0;
    for (int s = 0; s < WIN_STRIPS; s++) begin
      row_index[s] = i_look_index[row_offset[WIN_ROW_W-1:0]][s];
    end
    lo_index = row_index[lo_offset[WIN_STRIP_W-1:0]];
    hi_index = row_index[hi_offset[WIN_STRIP_W-1:0]];
    lo_bank  = clamp_strip_lo_r[0];
  end

  logic                                  tile_line_outside_r;
  logic                                  tile_lo_odd_r;
  logic        [ BANKS-1:0]              tile_need_r;
  logic        [ BANKS-1:0][INDEX_W-1:0] tile_index_r;
  logic        [LINE_W-1:0]              tile_line_r;
  logic        [SLOT_W-1:0]              tile_slot_r;
  logic        [  BY_W-1:0]              tile_block_row_r;
  logic signed [ OFF_W-1:0]              tile_offset_r;
  logic        [ LIM_W-1:0]              tile_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tile_valid_r <= 1'b0;
    end else if (clamp_move) begin
      tile_valid_r <= 1'b1;
    end else if (i_grant) begin
      tile_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clamp_move) begin
      tile_need_r[lo_bank]   <= lo_in;
      tile_need_r[!lo_bank]  <= hi_in;
      tile_index_r[lo_bank]  <= lo_index;
      tile_index_r[!lo_bank] <= hi_index;
      tile_lo_odd_r          <= lo_bank;
      tile_line_r            <= clamp_line_r;
      tile_line_outside_r    <= clamp_line_outside_r;
      tile_slot_r            <= clamp_slot_r;
      tile_block_row_r       <= clamp_block_row_r;
      tile_offset_r          <= clamp_offset_r;
      tile_limit_r           <= clamp_limit_r;
    end
  end

  always_comb begin
    o_read_valid = tile_valid_r;
    for (int b = 0; b < BANKS; b++) begin
      if (tile_need_r[b] && (i_tile_state[b] != TILE_VALID)) begin
        o_read_valid = 1'b0;
      end
    end
  end

  assign o_read_need  = tile_need_r;
  assign o_read_index = tile_index_r;
  assign o_read_line  = tile_line_r;

  // per-column source index and outside flag
  logic [SEG_PIXELS-1:0][IDX_W-1:0] col_index;
  logic [SEG_PIXELS-1:0]            col_outside;

  always_comb begin
    for (int i = 0; i < SEG_PIXELS; i++) begin
      logic signed [OFF_W:0] column;
      column = (OFF_W + 1)'(tile_offset_r) + (OFF_W + 1)'(i);
      col_outside[i] = (column < 0) || (column > $signed({2'b00, tile_limit_r}));
      if (column < 0) begin
        col_index[i] = '0;
      end else if (column > $signed({2'b00, tile_limit_r})) begin
        col_index[i] = IDX_W'(tile_limit_r);
      end else begin
        col_index[i] = IDX_W'(column);
      end
    end
  end

  // failed-slot poison is read live so that a re-read gives the same answer
  logic             fail_poison;
  logic [BANKS-1:0] bank_poison;

  assign fail_poison = slot_commit_of(
      i_slot_commit, tile_slot_r
  ).failed && (tile_block_row_r >= slot_commit_of(
      i_slot_commit, tile_slot_r
  ).fail_row);

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_poison[b] = tile_need_r[b] && (i_tile_poison[b] || fail_poison);
    end
  end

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
      sel_line_outside_r <= tile_line_outside_r;
      sel_lo_odd_r       <= tile_lo_odd_r;
      sel_poison_lo_r    <= tile_lo_odd_r ? bank_poison[1] : bank_poison[0];
      sel_poison_hi_r    <= tile_lo_odd_r ? bank_poison[0] : bank_poison[1];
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
  a_rsp_accounting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(outstanding_r) == 32'(head_count) + 32'(clamp_valid_r) + 32'(tile_valid_r) +
                          32'(sel_valid_r) + 32'(rsp_valid_r));
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));
  a_grant_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_read_valid);
  a_ref_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_pop |-> head_ctx_valid && head_ref_avail);
  a_handle_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_pop |-> 32'(head.handle) < HANDLES);
  a_strips_adjacent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_pop |-> (strip_hi == strip_lo) || (strip_hi == strip_lo + 1'b1));
  a_line_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clamp_move |-> row_in);
  for (genvar b = 0; b < BANKS; b++) begin : g_check
    a_tile_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tile_valid_r && tile_need_r[b] |-> i_tile_state[b] != TILE_EMPTY);
  end
`endif

endmodule
