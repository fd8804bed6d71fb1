// =============================================================================
// vtnr_cache_fill.sv : refill queue and burst requests of one cache
// =============================================================================

module vtnr_cache_fill
  import vtnr_pkg::*;
  import vtnr_cache_pkg::*;
#(
    parameter  int unsigned TILES      = CACHE_TILES,
    localparam int unsigned BANK_SLOTS = TILES / CACHE_BANKS,
    localparam int unsigned INDEX_W    = $clog2(BANK_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t         [  NUM_CTX-1:0] i_ctx_table,
    input slot_commit_t [NUM_SLOTS-1:0] i_slot_commit,

    // refills queued by the walker
    input  logic                    i_push_valid,
    output logic                    o_push_ready,
    input  logic      [  CTX_W-1:0] i_push_ctx,
    input  tile_tag_t               i_push_tag,
    input  logic                    i_push_bank,
    input  logic      [INDEX_W-1:0] i_push_index,

    // DMA read requester
    output logic        o_rd_req_valid,
    input  logic        i_rd_req_ready,
    output dma_rd_req_t o_rd_req,
    input  logic        i_rd_valid,
    input  logic        i_rd_last,
    input  logic        i_rd_err,

    // bank writes, one per beat
    output logic               o_beat_valid,
    output logic               o_beat_bank,
    output logic [INDEX_W-1:0] o_beat_index,
    output logic [ LINE_W-1:0] o_beat_line,
    output logic               o_done_valid,
    output logic               o_done_poison
);

  localparam int unsigned DEPTH = REFILL_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned LINE_IDX_W = STRIP_W + DIM_W;

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    tile_tag_t          tag;
    logic               bank;
    logic [INDEX_W-1:0] index;
  } refill_t;

  // ===========================================================================
  // Refill ring
  // ===========================================================================

  // Entries are queued by the walker, issued in order once their rows are
  // committed, and retired in order as their last beats arrive.
  refill_t               ring_r       [DEPTH];
  logic    [  PTR_W-1:0] push_ptr_r;
  logic    [  PTR_W-1:0] issue_ptr_r;
  logic    [  PTR_W-1:0] retire_ptr_r;
  logic    [COUNT_W-1:0] count_r;
  logic    [COUNT_W-1:0] queued_r;
  logic                  push;
  logic                  issue;
  logic                  done;

  assign o_push_ready = (count_r != COUNT_W'(DEPTH));
  assign push         = i_push_valid && o_push_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_ptr_r   <= '0;
      issue_ptr_r  <= '0;
      retire_ptr_r <= '0;
      count_r      <= '0;
      queued_r     <= '0;
    end else begin
      if (push) begin
        push_ptr_r <= push_ptr_r + 1'b1;
      end
      if (issue) begin
        issue_ptr_r <= issue_ptr_r + 1'b1;
      end
      if (done) begin
        retire_ptr_r <= retire_ptr_r + 1'b1;
      end
      count_r  <= count_r + COUNT_W'(push) - COUNT_W'(done);
      queued_r <= queued_r + COUNT_W'(push) - COUNT_W'(issue);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      ring_r[push_ptr_r] <= '{
          ctx: i_push_ctx,
          tag: i_push_tag,
          bank: i_push_bank,
          index: i_push_index
      };
    end
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic      [      CTX_W-1:0] head_ctx;
  tile_tag_t                   head_tag;
  logic      [       BY_W-1:0] head_block_row;
  logic                        head_covered;
  logic                        addr_valid_r;
  logic                        line_valid_r;
  logic      [REQ_COUNT_W-1:0] req_count;
  logic      [REQ_COUNT_W-1:0] path_count;

  assign head_ctx = ring_r[issue_ptr_r].ctx;
  assign head_tag = ring_r[issue_ptr_r].tag;
  assign head_block_row = i_ctx_table[head_ctx].cfg.block16 ? BY_W'(head_tag.row >> 1)
                                                            : BY_W'(head_tag.row);
  assign head_covered = slot_commit_of(i_slot_commit, head_tag.slot).pix_rows > head_block_row;
  assign path_count = REQ_COUNT_W'(addr_valid_r) + REQ_COUNT_W'(line_valid_r) + req_count;
  assign issue = (queued_r != '0) && head_covered && (path_count < REQ_COUNT_W'(REQ_DEPTH));

  // ===========================================================================
  // Burst address
  // ===========================================================================

  logic        [     CTX_W-1:0] addr_ctx_r;
  logic        [    SLOT_W-1:0] addr_slot_r;
  logic        [   STRIP_W-1:0] addr_strip_r;
  logic        [TILE_ROW_W-1:0] addr_row_r;
  logic        [     CTX_W-1:0] line_ctx_r;
  logic        [    SLOT_W-1:0] line_slot_r;
  logic        [   FRAME_W-1:0] line_frame_r;
  logic        [LINE_IDX_W-1:0] line_index_r;
  logic        [    PAGE_W-1:0] line_base_r;
  dma_rd_req_t                  req_new;

  /* verilator lint_off UNUSEDSIGNAL */
  // room is reserved through path_count before a refill is issued
  logic                         req_room;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_valid_r <= 1'b0;
      line_valid_r <= 1'b0;
    end else begin
      addr_valid_r <= issue;
      line_valid_r <= addr_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      addr_ctx_r   <= head_ctx;
      addr_slot_r  <= head_tag.slot;
      addr_strip_r <= head_tag.strip;
      addr_row_r   <= head_tag.row;
    end
    if (addr_valid_r) begin
      line_ctx_r <= addr_ctx_r;
      line_slot_r <= addr_slot_r;
      line_frame_r <= i_ctx_table[addr_ctx_r].frame;
      line_index_r <= LINE_IDX_W'(addr_strip_r) * LINE_IDX_W'(i_ctx_table[addr_ctx_r].geom.height_pad) +
                      LINE_IDX_W'({addr_row_r, 3'b000});
      line_base_r <= slot_base_of(i_ctx_table[addr_ctx_r].cfg, addr_slot_r);
    end
  end

  assign req_new.addr  = {line_base_r, PAGE_BITS'(0)} + ADDR_W'({line_index_r, 5'b00000});
  assign req_new.beats = REQ_BEATS_W'(TILE_LINES);
  assign req_new.ctx   = line_ctx_r;
  assign req_new.slot  = line_slot_r;
  assign req_new.frame = line_frame_r;

  vtnr_fifo #(
      .WIDTH($bits(dma_rd_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(line_valid_r),
      .o_ready(req_room),
      .i_data (req_new),
      .o_valid(o_rd_req_valid),
      .i_ready(i_rd_req_ready),
      .o_data (o_rd_req),
      .o_count(req_count)
  );

  // ===========================================================================
  // Beats
  // ===========================================================================

  logic [LINE_W-1:0] beat_r;
  logic              beat_err_r;

  assign done = i_rd_valid && (beat_r == LINE_W'(TILE_LINES - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r     <= '0;
      beat_err_r <= 1'b0;
    end else if (i_rd_valid) begin
      beat_r     <= beat_r + 1'b1;
      beat_err_r <= done ? 1'b0 : (beat_err_r || i_rd_err);
    end
  end

  assign o_beat_valid  = i_rd_valid;
  assign o_beat_bank   = ring_r[retire_ptr_r].bank;
  assign o_beat_index  = ring_r[retire_ptr_r].index;
  assign o_beat_line   = beat_r;
  assign o_done_valid  = done;
  assign o_done_poison = beat_err_r || i_rd_err;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [COUNT_W:0] in_flight;

  assign in_flight = (COUNT_W + 1)'(count_r) - (COUNT_W + 1)'(queued_r) -
                     (COUNT_W + 1)'(path_count);

  a_queued_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_r <= count_r);
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> (count_r > queued_r) && (in_flight != '0) && !in_flight[COUNT_W]);
  a_beat_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> (i_rd_last == done));
  a_req_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_valid_r |-> req_room);
  a_rd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));
`endif

endmodule
