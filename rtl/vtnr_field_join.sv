// =============================================================================
// vtnr_field_join.sv : field valid flags after the warp's read check
// =============================================================================

module vtnr_field_join
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // field items from the confidence unit
    input  logic        i_item_valid,
    output logic        o_item_ready,
    input  field_item_t i_item,

    // block records from the warp
    input  logic       i_rec_valid,
    output logic       o_rec_ready,
    input  block_rec_t i_rec,

    // field writer
    output logic        o_item_valid,
    input  logic        i_item_ready,
    output field_item_t o_item,

    // statistics
    output logic       o_stat_valid,
    input  logic       i_stat_ready,
    output block_rec_t o_stat
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Items wait here for the blocks still queued between the confidence unit
  // and the warp's load stage (4 + 8 + 1), so the queue must not be shallower.
  localparam int unsigned ITEM_DEPTH = 16;
  localparam int unsigned REC_DEPTH = 4;
  localparam int unsigned ITEM_COUNT_W = $clog2(ITEM_DEPTH + 5);
  localparam int unsigned REC_COUNT_W = $clog2(REC_DEPTH + 1);

  typedef struct packed {
    logic [CTX_W-1:0]    ctx;
    logic [BX_W-1:0]     bx;
    logic [BY_W-1:0]     by;
    logic [NUM_REFS-1:0] failed;
  } fail_t;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  logic                           item_head_valid;
  field_item_t                    item_head;
  logic                           rec_fifo_ready;
  logic                           fail_head_valid;
  fail_t                          fail_in;
  fail_t                          fail_head;
  logic                           pop;

  /* verilator lint_off UNUSEDSIGNAL */
  // flow control uses the ready outputs
  logic        [ITEM_COUNT_W-1:0] item_count;
  logic        [ REC_COUNT_W-1:0] rec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Field items
  // ===========================================================================

  vtnr_fifo_ram #(
      .WIDTH($bits(field_item_t)),
      .DEPTH(ITEM_DEPTH)
  ) u_item_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_item_valid),
      .o_ready(o_item_ready),
      .i_data (i_item),
      .o_valid(item_head_valid),
      .i_ready(pop),
      .o_data (item_head),
      .o_count(item_count)
  );

  // ===========================================================================
  // Block records
  // ===========================================================================

  // A record is taken only when the statistics unit takes it in the same
  // cycle, so both see every block once.
  assign o_rec_ready    = rec_fifo_ready && i_stat_ready;
  assign o_stat_valid   = i_rec_valid && rec_fifo_ready;
  assign o_stat         = i_rec;

  assign fail_in.ctx    = i_rec.ctx;
  assign fail_in.bx     = i_rec.bx;
  assign fail_in.by     = i_rec.by;
  assign fail_in.failed = i_rec.failed;

  vtnr_fifo #(
      .WIDTH($bits(fail_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rec_valid && i_stat_ready),
      .o_ready(rec_fifo_ready),
      .i_data (fail_in),
      .o_valid(fail_head_valid),
      .i_ready(pop),
      .o_data (fail_head),
      .o_count(rec_count)
  );

  // ===========================================================================
  // Join
  // ===========================================================================

  assign o_item_valid = item_head_valid && fail_head_valid;
  assign pop          = o_item_valid && i_item_ready;

  always_comb begin
    o_item             = item_head;
    o_item.entry.valid = item_head.entry.valid & ~fail_head.failed;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_same_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item_valid |-> fail_head.ctx == item_head.ctx && fail_head.bx == item_head.bx
                  && fail_head.by == item_head.by);
  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_valid && !o_rec_ready |=> i_rec_valid && $stable(
      i_rec
  ));
  a_item_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item_valid && !i_item_ready |=> o_item_valid && $stable(
      o_item
  ));
  a_stat_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stat_valid && i_stat_ready |-> o_rec_ready);
`endif

endmodule
