// =============================================================================
// vtnr_blend.sv : persistence blend of median and current pixel
// =============================================================================

module vtnr_blend
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // every stage moves when i_advance is high
    input  logic               i_advance,
    input  logic               i_valid,
    input  logic [PIXEL_W-1:0] i_median,
    input  logic [PIXEL_W-1:0] i_cur,
    input  logic [        8:0] i_weight,
    output logic               o_valid,
    output logic [PIXEL_W-1:0] o_pixel
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned PRODUCT_W = PIXEL_W + WEIGHT_W;
  localparam int unsigned TOTAL_W = PRODUCT_W + 1;

  localparam logic [WEIGHT_W-1:0] WEIGHT_ONE = WEIGHT_W'(256);
  localparam logic [TOTAL_W-1:0] ROUND_HALF = TOTAL_W'(128);

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                 input_valid_r;
  logic [  PIXEL_W-1:0] median_r;
  logic [  PIXEL_W-1:0] cur_r;
  logic [ WEIGHT_W-1:0] weight_r;
  logic [ WEIGHT_W-1:0] weight_rest_r;

  logic                 product_valid_r;
  logic [PRODUCT_W-1:0] median_product_r;
  logic [PRODUCT_W-1:0] cur_product_r;

  logic                 pixel_valid_r;
  logic [  PIXEL_W-1:0] pixel_r;
  logic [  TOTAL_W-1:0] total;

  // ===========================================================================
  // Input register and complementary weight
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      median_r      <= i_median;
      cur_r         <= i_cur;
      weight_r      <= i_weight;
      weight_rest_r <= WEIGHT_ONE - i_weight;
    end
  end

  // ===========================================================================
  // Products
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      median_product_r <= median_r * weight_r;
      cur_product_r    <= cur_r * weight_rest_r;
    end
  end

  // ===========================================================================
  // Rounded sum
  // ===========================================================================

  // The weights add up to 256, so the sum shifted by eight always fits the
  // pixel width.
  assign total = {1'b0, median_product_r} + {1'b0, cur_product_r} + ROUND_HALF;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      pixel_r <= PIXEL_W'(total >> 8);
    end
  end

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_valid_r   <= 1'b0;
      product_valid_r <= 1'b0;
      pixel_valid_r   <= 1'b0;
    end else if (i_advance) begin
      input_valid_r   <= i_valid;
      product_valid_r <= input_valid_r;
      pixel_valid_r   <= product_valid_r;
    end
  end

  assign o_valid = pixel_valid_r;
  assign o_pixel = pixel_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_weight_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_advance && i_valid |-> i_weight <= WEIGHT_ONE);
  a_sum_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    product_valid_r |-> (total >> (PIXEL_W + 8)) == '0);
`endif

endmodule
