// =============================================================================
// vtnr_emitter.sv : raster emitter for AXI4-Stream video out
// =============================================================================

module vtnr_emitter
  import vtnr_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,

  input  ctx_t [NUM_CTX-1:0]         i_ctx_table,
  input  logic                       i_row_valid,
  input  row_t                       i_row,

  // line buffer reads
  output logic                       o_lb_req_valid,
  input  logic                       i_lb_req_ready,
  output lb_req_t                    o_lb_req,
  input  logic                       i_lb_rsp_valid,
  input  logic [WORD_W-1:0]          i_lb_rsp_data,

  // AXI4-Stream video out
  output logic                       o_m_tvalid,
  input  logic                       i_m_tready,
  output logic [PIXEL_W-1:0]         o_m_tdata,
  output logic                       o_m_tuser,
  output logic                       o_m_tlast,

  output logic                       o_px_emitted,
  output logic [LINESEQ_W-1:0]       o_lines_released,
  output logic                       o_frame_emitted,
  output logic [CTX_W-1:0]           o_frame_emitted_ctx
);

endmodule
