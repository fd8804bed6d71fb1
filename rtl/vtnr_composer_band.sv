// =============================================================================
// vtnr_composer_band.sv : field band of frame t-1 for the composer
// =============================================================================

module vtnr_composer_band
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input slot_commit_t [NUM_SLOTS-1:0] i_slot_commit,

    // frame start, taken at any time
    input logic               i_start,
    input logic [  CTX_W-1:0] i_start_ctx,
    input logic [FRAME_W-1:0] i_start_frame,
    input logic [ SLOT_W-1:0] i_start_slot,
    input logic [ ADDR_W-1:0] i_start_base,
    input logic [   BX_W-1:0] i_start_blocks_x,
    input logic [   BY_W-1:0] i_start_blocks_y,
    input logic               i_start_block16,
    input logic [RANGE_W-1:0] i_start_range,
    input logic [  DIM_W-1:0] i_start_height,

    // descriptor at the front
    input logic [CTX_W-1:0] i_cur_ctx,
    input logic [ BY_W-1:0] i_cur_by,

    // residency of one row
    input  logic [BY_W-1:0] i_query_ey,
    output logic            o_query_ready,
    output logic            o_query_failed,

    // entry read from the queried row, data one cycle later
    input  logic                   i_entry_rd,
    input  logic        [BX_W-1:0] i_entry_ex,
    output band_entry_t            o_entry,

    // DMA read requester
    output logic                     o_rd_req_valid,
    input  logic                     i_rd_req_ready,
    output dma_rd_req_t              o_rd_req,
    input  logic                     i_rd_valid,
    input  logic        [WORD_W-1:0] i_rd_data,
    input  logic                     i_rd_last,
    input  logic                     i_rd_err
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned RING_W = $clog2(FIELD_BAND_ROWS);
  localparam int unsigned BANK_COLS = MAX_WIDTH / 16;  // entries per bank and row
  localparam int unsigned COL_W = $clog2(BANK_COLS);
  localparam int unsigned BANK_DEPTH = FIELD_BAND_ROWS * BANK_COLS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned INDEX_W = BX_W + BY_W;  // entry index in the frame
  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned ENTRY_W = $bits(field_entry_t);

  // a read in flight, in DMA order
  typedef struct packed {
    logic [RING_W-1:0] pos;
    logic              odd;  // the row starts on an odd entry
  } pending_t;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // frame
  logic                                                 active_r;
  logic         [          CTX_W-1:0]                   ctx_r;
  logic         [        FRAME_W-1:0]                   frame_r;
  logic         [         SLOT_W-1:0]                   slot_r;
  logic         [         ADDR_W-1:0]                   base_r;
  logic         [           BX_W-1:0]                   blocks_x_r;
  logic         [           BY_W-1:0]                   blocks_y_r;
  logic                                                 block16_r;
  logic         [        RANGE_W-1:0]                   range_r;
  logic         [          DIM_W-1:0]                   height_r;

  // rows allowed by the front's progress
  pos_t                                                 centre_y;
  pos_t                                                 low_y;
  pos_t                                                 high_y;
  logic         [           BY_W-1:0]                   low_row_r;
  logic         [           BY_W-1:0]                   high_row_r;
  logic                                                 bounds_valid_r;

  // requests
  logic         [           BY_W-1:0]                   req_row_r;
  logic         [        INDEX_W-1:0]                   req_start_r;
  logic                                                 req_valid_r;
  dma_rd_req_t                                          req_r;
  logic         [          OUT_W-1:0]                   outstanding;
  logic         [         RING_W-1:0]                   req_pos;
  logic                                                 ring_room;
  logic                                                 pos_free;
  logic                                                 req_issue;
  logic                                                 req_take;
  logic                                                 commit_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  // the band reads only the field counter and the failure of its slot
  slot_commit_t                                         slot_commit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 slot_fail;

  // ring state
  logic         [FIELD_BAND_ROWS-1:0]                   tag_valid_r;
  logic         [FIELD_BAND_ROWS-1:0][        BY_W-1:0] tag_r;
  logic         [FIELD_BAND_ROWS-1:0][     FRAME_W-1:0] tag_frame_r;
  logic         [FIELD_BAND_ROWS-1:0]                   done_r;
  logic         [FIELD_BAND_ROWS-1:0]                   failed_r;
  logic         [         RING_W-1:0]                   query_pos;

  // beats
  logic                                                 beat_valid_r;
  logic         [         WORD_W-1:0]                   beat_data_r;
  logic                                                 beat_last_r;
  logic                                                 beat_error_r;
  logic                                                 beat_end;
  pending_t                                             pending_in;
  pending_t                                             fill;
  logic                                                 fill_valid;
  logic                                                 pending_ready;
  logic         [          COL_W-1:0]                   fill_beat_r;
  logic                                                 fill_error_r;
  logic                                                 fill_odd;

  // banks
  logic         [                1:0]                   bank_wr;
  logic         [                1:0][ BANK_ADDR_W-1:0] bank_wr_addr;
  logic         [                1:0][FIELD_BAND_W-1:0] bank_wr_data;
  logic         [                1:0]                   bank_wr_r;
  logic         [                1:0][ BANK_ADDR_W-1:0] bank_wr_addr_r;
  logic         [                1:0][FIELD_BAND_W-1:0] bank_wr_data_r;
  logic                                                 wr_end_r;
  logic         [         RING_W-1:0]                   wr_pos_r;
  logic                                                 wr_error_r;
  logic         [                1:0][FIELD_BAND_W-1:0] bank_rd_data;
  logic         [    BANK_ADDR_W-1:0]                   bank_rd_addr;
  logic                                                 rd_bank_r;

  // ===========================================================================
  // Frame
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= 1'b0;
      block16_r <= 1'b0;
    end else if (i_start) begin
      active_r  <= 1'b1;
      block16_r <= i_start_block16;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      ctx_r      <= i_start_ctx;
      frame_r    <= i_start_frame;
      slot_r     <= i_start_slot;
      base_r     <= i_start_base;
      blocks_x_r <= i_start_blocks_x;
      blocks_y_r <= i_start_blocks_y;
      range_r    <= i_start_range;
      height_r   <= i_start_height;
    end
  end

  // ===========================================================================
  // Rows allowed
  // ===========================================================================

  // Rows from the lowest one that row i_cur_by can reach up to the highest
  // one that row i_cur_by + 1 can reach may be held. Both bounds lag the
  // front by a cycle, which only delays a request.
  always_comb begin
    if (block16_r) begin
      centre_y = pos_t'({i_cur_by, 4'b0000}) + pos_t'(8);
      low_y    = centre_y - pos_t'(range_r);
      high_y   = centre_y + pos_t'(16) + pos_t'(range_r);
    end else begin
      centre_y = pos_t'({i_cur_by, 3'b000}) + pos_t'(4);
      low_y    = centre_y - pos_t'(range_r);
      high_y   = centre_y + pos_t'(8) + pos_t'(range_r);
    end
    if (low_y < 0) begin
      low_y = '0;
    end
    if (high_y > pos_t'(height_r) - pos_t'(1)) begin
      high_y = pos_t'(height_r) - pos_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_row_r  <= '0;
      high_row_r <= '0;
    end else begin
      low_row_r  <= block16_r ? BY_W'(low_y >>> 4) : BY_W'(low_y >>> 3);
      high_row_r <= block16_r ? BY_W'(high_y >>> 4) : BY_W'(high_y >>> 3);
    end
  end

  // The bounds follow the settings taken at the start one cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bounds_valid_r <= 1'b0;
    end else begin
      bounds_valid_r <= active_r && !i_start;
    end
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  always_comb begin
    slot_commit = i_slot_commit[0];
    for (int slot = 1; slot < NUM_SLOTS; slot++) begin
      if (slot_r == SLOT_W'(slot)) begin
        slot_commit = i_slot_commit[slot];
      end
    end
  end

  assign commit_ok = slot_commit.field_rows > req_row_r;
  assign slot_fail = slot_commit.failed && (req_row_r >= slot_commit.fail_row);

  // A row may replace the one eight above it once the current block row can
  // no longer reach that one. Its ring position must also hold no read in
  // flight, which at a frame start may still belong to the previous frame.
  assign req_pos = RING_W'(req_row_r);
  assign ring_room = (BY_W + 1)'(req_row_r) < (BY_W + 1)'(low_row_r) + (BY_W + 1)'(FIELD_BAND_ROWS);
  assign pos_free = !tag_valid_r[req_pos] || done_r[req_pos];
  assign req_issue = active_r && bounds_valid_r && !i_start && !req_valid_r && (i_cur_ctx == ctx_r)
                  && (req_row_r < blocks_y_r) && (req_row_r <= high_row_r) && ring_room && pos_free
                  && (32'(outstanding) < MAX_OUTSTANDING) && commit_ok;
  assign req_take = o_rd_req_valid && i_rd_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (req_issue) begin
      req_valid_r <= 1'b1;
    end else if (req_take) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_issue) begin
      req_r.addr  <= base_r + ADDR_W'({req_start_r[INDEX_W-1:1], 5'b00000});
      req_r.beats <= REQ_BEATS_W'((32'(blocks_x_r) + 32'(req_start_r[0]) + 32'd1) >> 1);
      req_r.ctx   <= ctx_r;
      req_r.frame <= frame_r;
      req_r.slot  <= slot_r;
    end
  end

  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req       = req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_row_r   <= '0;
      req_start_r <= '0;
    end else if (i_start) begin
      req_row_r   <= '0;
      req_start_r <= '0;
    end else if (req_issue) begin
      req_row_r   <= req_row_r + 1'b1;
      req_start_r <= req_start_r + INDEX_W'(blocks_x_r);
    end
  end

  // reads in flight, oldest first
  assign pending_in.pos = req_pos;
  assign pending_in.odd = req_start_r[0];
  assign beat_end       = beat_valid_r && beat_last_r;

  vtnr_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_pending (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(req_issue),
      .o_ready(pending_ready),
      .i_data (pending_in),
      .o_valid(fill_valid),
      .i_ready(beat_end),
      .o_data (fill),
      .o_count(outstanding)
  );

  // ===========================================================================
  // Ring state
  // ===========================================================================

  // Rows are keyed by row and frame, so a frame start leaves the ring as it
  // is and the previous frame's reads complete into their own positions. A
  // row is marked done from the write stage, in the cycle its last entries
  // reach the banks.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
      done_r      <= '0;
      failed_r    <= '0;
    end else begin
      if (wr_end_r) begin
        done_r[wr_pos_r] <= 1'b1;
        if (wr_error_r) begin
          failed_r[wr_pos_r] <= 1'b1;
        end
      end
      if (req_issue) begin
        tag_valid_r[req_pos] <= 1'b1;
        done_r[req_pos]      <= 1'b0;
        failed_r[req_pos]    <= slot_fail;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_issue) begin
      tag_r[req_pos]       <= req_row_r;
      tag_frame_r[req_pos] <= frame_r;
    end
  end

  assign query_pos = RING_W'(i_query_ey);
  assign o_query_ready  = tag_valid_r[query_pos] && done_r[query_pos]
                       && (tag_r[query_pos] == i_query_ey) && (tag_frame_r[query_pos] == frame_r);
  assign o_query_failed = failed_r[query_pos];

  // ===========================================================================
  // Beats
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_last_r  <= 1'b0;
      beat_error_r <= 1'b0;
    end else if (i_rd_valid) begin
      beat_last_r  <= i_rd_last;
      beat_error_r <= i_rd_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      beat_data_r <= i_rd_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_beat_r  <= '0;
      fill_error_r <= 1'b0;
    end else if (beat_valid_r) begin
      if (beat_last_r) begin
        fill_beat_r  <= '0;
        fill_error_r <= 1'b0;
      end else begin
        fill_beat_r  <= fill_beat_r + 1'b1;
        fill_error_r <= fill_error_r || beat_error_r;
      end
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Even block columns go to bank 0 and odd ones to bank 1. A row that starts
  // on an odd entry has its first column in the upper half of its first beat,
  // and the lower half of that beat belongs to the row above.
  assign fill_odd = fill.odd;

  /* verilator lint_off UNUSEDSIGNAL */
  // reference index 3 and the reserved bytes are not kept
  function automatic band_entry_t reduce(input field_entry_t entry);
    band_entry_t reduced;
    reduced.reserved = '0;
    reduced.valid    = entry.valid[2:0];
    reduced.vec      = entry.vec[2:0];
    return reduced;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    field_entry_t low_entry;
    field_entry_t high_entry;
    low_entry       = field_entry_t'(beat_data_r[ENTRY_W-1:0]);
    high_entry      = field_entry_t'(beat_data_r[2*ENTRY_W-1:ENTRY_W]);

    bank_wr[0]      = beat_valid_r;
    bank_wr_addr[0] = {fill.pos, fill_beat_r};
    bank_wr_data[0] = fill_odd ? reduce(high_entry) : reduce(low_entry);

    bank_wr[1]      = beat_valid_r && !(fill_odd && (fill_beat_r == '0));
    bank_wr_addr[1] = {fill.pos, fill_beat_r - COL_W'(fill_odd)};
    bank_wr_data[1] = fill_odd ? reduce(low_entry) : reduce(high_entry);
  end

  // The writes are registered once more, so that each address bit reaches
  // the macros of its bank from a flop rather than through the column
  // arithmetic.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_wr_r <= '0;
      wr_end_r  <= 1'b0;
    end else begin
      bank_wr_r <= bank_wr;
      wr_end_r  <= beat_end;
    end
  end

  always_ff @(posedge i_clk) begin
    bank_wr_addr_r <= bank_wr_addr;
    bank_wr_data_r <= bank_wr_data;
    wr_pos_r       <= fill.pos;
    wr_error_r     <= fill_error_r || beat_error_r;
  end

  assign bank_rd_addr = {query_pos, COL_W'(i_entry_ex >> 1)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_bank_r <= 1'b0;
    end else if (i_entry_rd) begin
      rd_bank_r <= i_entry_ex[0];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    vtnr_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(FIELD_BAND_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (bank_wr_r[bank]),
        .i_wr_addr(bank_wr_addr_r[bank]),
        .i_wr_data(bank_wr_data_r[bank]),
        .i_rd_en  (i_entry_rd && (i_entry_ex[0] == 1'(bank))),
        .i_rd_addr(bank_rd_addr),
        .o_rd_data(bank_rd_data[bank])
    );
  end

  assign o_entry = band_entry_t'(bank_rd_data[rd_bank_r]);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [BY_W-1:0] req_sent_row_r;

  // row of the request on offer
  always_ff @(posedge i_clk) begin
    if (req_issue) begin
      req_sent_row_r <= req_row_r;
    end
  end

  a_read_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid |-> i_slot_commit[o_rd_req.slot].field_rows > req_sent_row_r);
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));
  a_req_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid |-> (o_rd_req.beats != '0) && (32'(o_rd_req.beats) <= 256));
  a_req_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid |-> o_rd_req.addr[4:0] == '0);
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid_r |-> fill_valid);
  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(outstanding) <= MAX_OUTSTANDING);
  a_pending_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_issue |-> pending_ready);
  a_fill_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r |-> tag_valid_r[fill.pos] && !done_r[fill.pos]);
`endif

endmodule
