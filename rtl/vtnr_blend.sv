// =============================================================================
// vtnr_blend.sv : persistence blend of median and current pixel
// =============================================================================

module vtnr_blend
  import vtnr_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // every stage moves when i_advance is high
  input  logic                  i_advance,
  input  logic                  i_valid,
  input  logic [PIXEL_W-1:0]    i_median,
  input  logic [PIXEL_W-1:0]    i_cur,
  input  logic [8:0]            i_weight,
  output logic                  o_valid,
  output logic [PIXEL_W-1:0]    o_pixel
);

endmodule
