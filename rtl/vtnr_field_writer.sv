// =============================================================================
// vtnr_field_writer.sv : vector-field entry write-back
// =============================================================================

module vtnr_field_writer
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  ctx_t        [NUM_CTX-1:0] i_ctx_table,
    input  logic                      i_item_valid,
    output logic                      o_item_ready,
    input  field_item_t               i_item,

    // DMA write requester
    output logic                     o_wr_req_valid,
    input  logic                     i_wr_req_ready,
    output dma_wr_req_t              o_wr_req,
    output logic                     o_wr_data_valid,
    input  logic                     i_wr_data_ready,
    output logic        [WORD_W-1:0] o_wr_data
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned DATA_DEPTH = 2 * MAX_BURST_BEATS;
  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 5);
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned ENTRY_W = $bits(field_entry_t);
  localparam int unsigned BURST_W = $clog2(MAX_BURST_BEATS + 1);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // The writer takes only the slot and field offset of a context.
  ctx_t                           ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           take;

  // item stage
  logic                           item_valid_r;
  field_item_t                    item_r;
  logic        [      ADDR_W-1:0] item_base_r;
  logic        [      SLOT_W-1:0] item_slot_r;
  logic                           frame_first;

  // beat assembly
  logic                           odd_r;  // next entry takes the upper half
  logic        [     ENTRY_W-1:0] low_r;
  logic        [      ADDR_W-1:0] beat_addr_r;
  logic        [      ADDR_W-1:0] beat_addr;
  logic                           odd;
  logic                           shared_beat;  // beat holds the previous row's last entry
  logic                           beat_push;
  logic        [      WORD_W-1:0] beat;

  // request assembly
  logic        [     BURST_W-1:0] burst_beats_r;
  logic        [      ADDR_W-1:0] burst_addr_r;
  logic        [      ADDR_W-1:0] burst_addr;
  logic        [     BURST_W-1:0] burst_beats;
  logic                           req_push;
  dma_wr_req_t                    req;

  logic                           data_ready;
  logic        [DATA_COUNT_W-1:0] data_count;
  logic                           req_ready;
  logic        [ REQ_COUNT_W-1:0] req_count;

  // ===========================================================================
  // Item stage
  // ===========================================================================

  // An item in the stage pushes at most one beat and one request, so one
  // free entry of each, counting the stage, is enough to take another.
  assign o_item_ready = (32'(data_count) + 32'(item_valid_r) < DATA_DEPTH)
                     && (32'(req_count) + 32'(item_valid_r) < REQ_DEPTH);
  assign take = i_item_valid && o_item_ready;
  assign ctx = i_ctx_table[i_item.ctx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      item_valid_r <= 1'b0;
    end else begin
      item_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      item_r <= i_item;
      item_slot_r <= ctx.slot;
      item_base_r <= {
        slot_base_of(ctx.cfg, ctx.slot) + PAGE_W'(ctx.geom.field_offset), PAGE_BITS'(0)
      };
    end
  end

  // ===========================================================================
  // Beat assembly
  // ===========================================================================

  // Entry e of a frame goes to half e mod 2 of beat e / 2. A row that ends on
  // a lower half writes the beat with a zero upper half, and the next row
  // writes the same beat again with both entries.
  assign frame_first = (item_r.bx == '0) && (item_r.by == '0);
  assign odd         = frame_first ? 1'b0 : odd_r;
  assign shared_beat = odd && (item_r.bx == '0);
  assign beat_addr   = frame_first ? item_base_r : beat_addr_r;
  assign beat_push   = item_valid_r && (odd || item_r.row_last);
  assign beat        = odd ? {item_r.entry, low_r} : {ENTRY_W'(0), item_r.entry};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      odd_r       <= 1'b0;
      beat_addr_r <= '0;
    end else if (item_valid_r) begin
      odd_r       <= !odd;
      beat_addr_r <= odd ? beat_addr + ADDR_W'(BEAT_BYTES) : beat_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (item_valid_r && !odd) begin
      low_r <= item_r.entry;
    end
  end

  // ===========================================================================
  // Request assembly
  // ===========================================================================

  assign burst_addr = (burst_beats_r == '0) ? beat_addr : burst_addr_r;
  assign burst_beats = burst_beats_r + 1'b1;

  // The beat shared with the previous row goes out alone and is charged to
  // that row. A failed write of it then fails the previous row as well, whose
  // last entry it overwrites.
  assign req_push = beat_push && (item_r.row_last || shared_beat
                 || (burst_beats == BURST_W'(MAX_BURST_BEATS)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_beats_r <= '0;
      burst_addr_r  <= '0;
    end else if (beat_push) begin
      burst_beats_r <= req_push ? '0 : burst_beats;
      burst_addr_r  <= burst_addr;
    end
  end

  assign req.addr     = burst_addr;
  assign req.beats    = REQ_BEATS_W'(burst_beats);
  assign req.ctx      = item_r.ctx;
  assign req.slot     = item_slot_r;
  assign req.row      = shared_beat ? item_r.by - 1'b1 : item_r.by;
  assign req.row_last = item_r.row_last;

  // ===========================================================================
  // Data and request FIFOs
  // ===========================================================================

  // A request enters its FIFO with its last beat.
  vtnr_fifo_ram #(
      .WIDTH(WORD_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_push),
      .o_ready(data_ready),
      .i_data (beat),
      .o_valid(o_wr_data_valid),
      .i_ready(i_wr_data_ready),
      .o_data (o_wr_data),
      .o_count(data_count)
  );

  vtnr_fifo #(
      .WIDTH($bits(dma_wr_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(req_push),
      .o_ready(req_ready),
      .i_data (req),
      .o_valid(o_wr_req_valid),
      .i_ready(i_wr_req_ready),
      .o_data (o_wr_req),
      .o_count(req_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_data_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> data_ready);
  a_req_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_push |-> req_ready);
  a_frame_last_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    item_valid_r && item_r.frame_last |-> item_r.row_last);
  a_shared_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    item_valid_r && shared_beat |-> burst_beats_r == '0 && !item_r.row_last);
  a_burst_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(burst_beats_r) < MAX_BURST_BEATS);
  a_item_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_item_valid && !o_item_ready |=> i_item_valid && $stable(
      i_item
  ));
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));
  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(
      o_wr_data
  ));

  // beats of taken requests not yet sent
  int unsigned owed_beats;
  logic        req_pop;
  logic        data_pop;

  assign req_pop  = o_wr_req_valid && i_wr_req_ready;
  assign data_pop = o_wr_data_valid && i_wr_data_ready;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_beats <= 0;
    end else begin
      owed_beats <= owed_beats + (req_pop ? 32'(o_wr_req.beats) : 0) - (data_pop ? 1 : 0);
    end
  end

  // row of the lower entry of the burst's first beat
  logic [BY_W-1:0] low_row_r;
  logic [BY_W-1:0] burst_row_r;
  logic [BY_W-1:0] first_row;

  assign first_row = odd ? low_row_r : item_r.by;

  always @(posedge i_clk) begin
    if (item_valid_r && !odd) begin
      low_row_r <= item_r.by;
    end
    if (beat_push && burst_beats_r == '0) begin
      burst_row_r <= first_row;
    end
  end

  // A request is charged to the lowest row whose entries it writes.
  a_req_lowest_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_push |-> req.row == ((burst_beats_r == '0) ? first_row : burst_row_r));

  a_data_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_pop |-> owed_beats != 0);
  a_data_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(data_count) >= owed_beats + (o_wr_req_valid ? 32'(o_wr_req.beats) : 0));
`endif

endmodule
