// =============================================================================
// vtnr_confidence.sv : per-block reference exclusion and scene cut
// =============================================================================

module vtnr_confidence
  import vtnr_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,

  input  ctx_t [NUM_CTX-1:0]         i_ctx_table,
  input  logic                       i_desc_valid,
  output logic                       o_desc_ready,
  input  desc_t                      i_desc,

  output logic                       o_desc_valid,
  input  logic                       i_desc_ready,
  output desc_t                      o_desc,

  output logic                       o_field_valid,
  input  logic                       i_field_ready,
  output field_item_t                o_field,

  output logic                       o_scene_cut_valid,
  output logic [CTX_W-1:0]           o_scene_cut_ctx,
  output logic                       o_scene_cut
);

endmodule
