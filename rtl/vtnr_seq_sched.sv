// =============================================================================
// vtnr_seq_sched.sv : block scheduler for finished block rows
// =============================================================================

module vtnr_seq_sched
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the block count and the references of a context are needed here.
    input ctx_t [NUM_CTX-1:0] i_ctx_table,
    /* verilator lint_on UNUSEDSIGNAL */

    // block rows from the input stage
    input  logic             i_row_done,
    input  row_t             i_row,
    input  logic             i_bsum_valid,
    output logic             o_bsum_ready,
    input  logic [SUM_W-1:0] i_bsum,

    // descriptors
    output logic  o_desc_valid,
    input  logic  i_desc_ready,
    output desc_t o_desc
);

  // ===========================================================================
  // Parameters and signals
  // ===========================================================================

  // Every block row held in the line buffer can be waiting here at 8x8
  // blocks, so the FIFO holds six rows and the row pulse needs no ready.
  localparam int unsigned ROW_FIFO_DEPTH = LB_LINES / 8;
  localparam int unsigned ROW_COUNT_W = $clog2(ROW_FIFO_DEPTH + 1);

  logic                    row_fifo_ready;
  logic                    row_valid;
  logic                    row_pop;
  row_t                    row_head;
  logic  [ROW_COUNT_W-1:0] row_count;
  logic  [       BX_W-1:0] row_blocks_x;
  logic  [   NUM_REFS-1:0] row_ref_avail;

  logic  [       BX_W-1:0] bx_r;
  logic                    block_last;
  logic                    load;
  logic                    desc_valid_r;
  desc_t                   desc_r;
  desc_t                   desc_nxt;

  // ===========================================================================
  // Row FIFO
  // ===========================================================================

  vtnr_fifo #(
      .WIDTH($bits(row_t)),
      .DEPTH(ROW_FIFO_DEPTH)
  ) u_row_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_row_done),
      .o_ready(row_fifo_ready),
      .i_data (i_row),
      .o_valid(row_valid),
      .i_ready(row_pop),
      .o_data (row_head),
      .o_count(row_count)
  );

  // ===========================================================================
  // Block walk
  // ===========================================================================

  assign row_blocks_x  = i_ctx_table[row_head.ctx].geom.blocks_x;
  assign row_ref_avail = i_ctx_table[row_head.ctx].ref_avail;
  assign block_last    = (bx_r == row_blocks_x - 1'b1);
  assign o_bsum_ready  = row_valid && (!desc_valid_r || i_desc_ready);
  assign load          = o_bsum_ready && i_bsum_valid;
  assign row_pop       = load && block_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bx_r <= '0;
    end else if (load) begin
      bx_r <= block_last ? '0 : bx_r + 1'b1;
    end
  end

  // ===========================================================================
  // Descriptor register
  // ===========================================================================

  // zero vectors, present references valid
  always_comb begin
    desc_nxt            = '0;
    desc_nxt.ctx        = row_head.ctx;
    desc_nxt.rowseq     = row_head.rowseq;
    desc_nxt.lb_line    = row_head.lb_line;
    desc_nxt.dec_group  = row_head.dec_group;
    desc_nxt.bx         = bx_r;
    desc_nxt.by         = row_head.by;
    desc_nxt.row_last   = block_last;
    desc_nxt.frame_last = block_last && row_head.frame_last;
    desc_nxt.block_sum  = i_bsum;
    desc_nxt.vec_valid  = row_ref_avail;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_valid_r <= 1'b0;
    end else if (load) begin
      desc_valid_r <= 1'b1;
    end else if (i_desc_ready) begin
      desc_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      desc_r <= desc_nxt;
    end
  end

  assign o_desc_valid = desc_valid_r;
  assign o_desc       = desc_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_row_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_done |-> row_fifo_ready);
  a_row_ctx_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_done |-> i_ctx_table[i_row.ctx].valid);
  a_head_ctx_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_valid |-> i_ctx_table[row_head.ctx].valid && row_count != '0);
  a_bx_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_valid |-> bx_r < row_blocks_x);
  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      o_desc
  ));
  a_bsum_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bsum_valid && !o_bsum_ready |=> i_bsum_valid && $stable(
      i_bsum
  ));
`endif

endmodule
