// =============================================================================
// vtnr_filter.sv : median, persistence blend and in-place write-back
// =============================================================================

module vtnr_filter
  import vtnr_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,

  input  ctx_t [NUM_CTX-1:0]         i_ctx_table,
  input  logic                       i_beat_valid,
  output logic                       o_beat_ready,
  input  pix_beat_t                  i_beat,

  input  wo_progress_t               i_wo_progress,

  // line buffer write-back
  output logic                       o_lb_req_valid,
  input  logic                       i_lb_req_ready,
  output lb_req_t                    o_lb_req,

  output logic                       o_row_filtered,
  output row_t                       o_row,
  output logic                       o_frame_filtered,
  output logic [CTX_W-1:0]           o_frame_filtered_ctx
);

endmodule
