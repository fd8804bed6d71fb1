// =============================================================================
// vtnr_median.sv : insertion-sort median of up to five candidates
// =============================================================================

module vtnr_median
  import vtnr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // every stage moves when i_advance is high
  input  logic                                i_advance,
  input  logic                                i_valid,
  input  logic [PIXEL_W-1:0]                  i_cur,
  input  logic [NUM_REFS-1:0][PIXEL_W-1:0]    i_cand,
  input  logic [NUM_REFS-1:0]                 i_cand_valid,
  output logic                                o_valid,
  output logic [PIXEL_W-1:0]                  o_median
);

endmodule
