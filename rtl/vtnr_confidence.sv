// =============================================================================
// vtnr_confidence.sv : per-block reference exclusion and scene cut
// =============================================================================

module vtnr_confidence
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the filter settings and the reference flags of a context are used.
    input  ctx_t  [NUM_CTX-1:0] i_ctx_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                i_desc_valid,
    output logic                o_desc_ready,
    input  desc_t               i_desc,

    output logic  o_desc_valid,
    input  logic  i_desc_ready,
    output desc_t o_desc,

    output logic        o_field_valid,
    input  logic        i_field_ready,
    output field_item_t o_field,

    output logic             o_scene_cut_valid,
    output logic [CTX_W-1:0] o_scene_cut_ctx,
    output logic             o_scene_cut
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned DESC_FIFO_DEPTH = 4;
  localparam int unsigned DESC_FIFO_COUNT_W = $clog2(DESC_FIFO_DEPTH + 1);
  localparam int unsigned FIELD_FIFO_DEPTH = 4;
  localparam int unsigned FIELD_FIFO_COUNT_W = $clog2(FIELD_FIFO_DEPTH + 1);

  localparam int unsigned PRODUCT_W = 8 + SAD_W;  // EXCL_MULT times DEV

  // Holds 256 x N_excl - CUT_FRACTION x N_avail over a frame of 512 x 512
  // blocks of 8x8, the largest count, plus a sign bit.
  localparam int unsigned BALANCE_W = 8 + BX_W + BY_W + 1;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                                 advance;

  // stage 1: descriptor
  logic                                 desc_valid_r;
  desc_t                                desc_r;

  // stage 2: product and context settings
  logic        [                   7:0] excl_mult;
  logic        [                   7:0] cut_fraction;
  logic        [          NUM_REFS-1:0] ref_avail;
  logic                                 product_valid_r;
  desc_t                                product_desc_r;
  logic        [         PRODUCT_W-1:0] product_r;
  logic        [          NUM_REFS-1:0] avail_r;
  logic        [                   7:0] cut_fraction_r;

  // stage 3: SAD test
  logic                                 test_valid_r;
  desc_t                                test_desc_r;
  logic        [          NUM_REFS-1:0] avail_test_r;
  logic        [          NUM_REFS-1:0] sad_excl_r;
  logic        [          NUM_REFS-1:0] sad_excl_nxt;
  logic signed [         BALANCE_W-1:0] balance_step_r;
  logic signed [         BALANCE_W-1:0] balance_step_nxt;

  // output and scene cut
  logic                                 push;
  logic        [          NUM_REFS-1:0] cut_mask;
  logic        [          NUM_REFS-1:0] keep;
  desc_t                                desc_out;
  field_item_t                          field_out;
  logic                                 desc_fifo_ready;
  logic                                 field_fifo_ready;
  logic signed [         BALANCE_W-1:0] balance_r;
  logic signed [         BALANCE_W-1:0] balance_nxt;
  logic                                 prev_cut_r;
  logic                                 frame_cut;
  logic                                 cut_valid_r;
  logic        [             CTX_W-1:0] cut_ctx_r;
  logic                                 cut_r;

  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, flow control uses the ready outputs.
  logic        [ DESC_FIFO_COUNT_W-1:0] desc_fifo_count;
  logic        [FIELD_FIFO_COUNT_W-1:0] field_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Flow control
  // ===========================================================================

  // Both outputs take a block in the same cycle, and the pipeline holds while
  // either FIFO is full.
  assign push    = test_valid_r && desc_fifo_ready && field_fifo_ready;
  assign advance = !test_valid_r || (desc_fifo_ready && field_fifo_ready);

  assign o_desc_ready = advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_valid_r    <= 1'b0;
      product_valid_r <= 1'b0;
      test_valid_r    <= 1'b0;
    end else if (advance) begin
      desc_valid_r    <= i_desc_valid;
      product_valid_r <= desc_valid_r;
      test_valid_r    <= product_valid_r;
    end
  end

  // ===========================================================================
  // Stage 1: descriptor register
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (advance) begin
      desc_r <= i_desc;
    end
  end

  // ===========================================================================
  // Stage 2: exclusion product
  // ===========================================================================

  assign excl_mult    = i_ctx_table[desc_r.ctx].cfg.excl_mult;
  assign cut_fraction = i_ctx_table[desc_r.ctx].cfg.cut_fraction;
  assign ref_avail    = i_ctx_table[desc_r.ctx].ref_avail;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      product_desc_r <= desc_r;
      product_r      <= PRODUCT_W'(excl_mult) * PRODUCT_W'(desc_r.dev_sum);
      avail_r        <= ref_avail & ~desc_r.failed;
      cut_fraction_r <= cut_fraction;
    end
  end

  // ===========================================================================
  // Stage 3: SAD test and scene-cut step
  // ===========================================================================

  always_comb begin
    for (int k = 0; k < NUM_REFS; k++) begin
      sad_excl_nxt[k] = avail_r[k] && product_desc_r.sad_valid[k] && product_desc_r.dev_valid
                     && (PRODUCT_W'({product_desc_r.sad[k], 4'b0000}) > product_r);
    end
  end

  // Each block moves the balance by +256 when reference index 0 is excluded
  // and by -CUT_FRACTION when it is available, so the frame's sum is positive
  // exactly when 256 x N_excl > CUT_FRACTION x N_avail.
  always_comb begin
    balance_step_nxt = '0;
    if (avail_r[0]) begin
      balance_step_nxt = -$signed(BALANCE_W'(cut_fraction_r));
      if (sad_excl_nxt[0]) begin
        balance_step_nxt = balance_step_nxt + BALANCE_W'(256);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      test_desc_r    <= product_desc_r;
      avail_test_r   <= avail_r;
      sad_excl_r     <= sad_excl_nxt;
      balance_step_r <= balance_step_nxt;
    end
  end

  // ===========================================================================
  // Keep flags and outputs
  // ===========================================================================

  // A cut of the previous frame in sequence removes references 2 to 4.
  assign cut_mask = prev_cut_r ? {{(NUM_REFS - 1) {1'b1}}, 1'b0} : '0;
  assign keep     = avail_test_r & ~sad_excl_r & ~cut_mask;

  always_comb begin
    desc_out              = test_desc_r;
    desc_out.keep         = keep;

    field_out             = '0;
    field_out.ctx         = test_desc_r.ctx;
    field_out.bx          = test_desc_r.bx;
    field_out.by          = test_desc_r.by;
    field_out.row_last    = test_desc_r.row_last;
    field_out.frame_last  = test_desc_r.frame_last;
    field_out.entry.vec   = test_desc_r.vec;
    field_out.entry.valid = test_desc_r.vec_valid & ~test_desc_r.failed;
  end

  vtnr_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_FIFO_DEPTH)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(desc_fifo_ready),
      .i_data (desc_out),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_ready),
      .o_data (o_desc),
      .o_count(desc_fifo_count)
  );

  vtnr_fifo #(
      .WIDTH($bits(field_item_t)),
      .DEPTH(FIELD_FIFO_DEPTH)
  ) u_field_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(field_fifo_ready),
      .i_data (field_out),
      .o_valid(o_field_valid),
      .i_ready(i_field_ready),
      .o_data (o_field),
      .o_count(field_fifo_count)
  );

  // ===========================================================================
  // Scene cut
  // ===========================================================================

  assign balance_nxt = balance_r + balance_step_r;
  assign frame_cut   = !balance_nxt[BALANCE_W-1] && (balance_nxt != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      balance_r   <= '0;
      prev_cut_r  <= 1'b0;
      cut_valid_r <= 1'b0;
      cut_ctx_r   <= '0;
      cut_r       <= 1'b0;
    end else begin
      cut_valid_r <= 1'b0;
      if (push) begin
        if (test_desc_r.frame_last) begin
          balance_r   <= '0;
          prev_cut_r  <= frame_cut;
          cut_valid_r <= 1'b1;
          cut_ctx_r   <= test_desc_r.ctx;
          cut_r       <= frame_cut;
        end else begin
          balance_r <= balance_nxt;
        end
      end
    end
  end

  assign o_scene_cut_valid = cut_valid_r;
  assign o_scene_cut_ctx   = cut_ctx_r;
  assign o_scene_cut       = cut_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_desc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      o_desc
  ));
  a_field_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_field_valid && !i_field_ready |=> o_field_valid && $stable(
      o_field
  ));
  a_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> desc_fifo_ready && field_fifo_ready);
  a_keep_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid |-> (o_desc.keep & ~i_ctx_table[o_desc.ctx].ref_avail) == '0);
  a_cut_after_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_valid_r |-> $past(
      push && test_desc_r.frame_last
  ));
  a_cut_masks_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && prev_cut_r |-> keep[NUM_REFS-1:1] == '0);
`endif

endmodule
