// =============================================================================
// vtnr_input.sv : video input, frame-length repair and decimation
// =============================================================================

module vtnr_input
  import vtnr_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // AXI4-Stream video in
  input  logic                          i_s_tvalid,
  output logic                          o_s_tready,
  input  logic [PIXEL_W-1:0]            i_s_tdata,
  input  logic                          i_s_tuser,
  input  logic                          i_s_tlast,

  // sequencer
  input  logic                          i_enable,
  input  logic                          i_cfg_ready,
  output logic                          o_sof_req,
  input  logic                          i_sof_grant,
  input  logic [CTX_W-1:0]              i_sof_ctx,
  input  ctx_t [NUM_CTX-1:0]            i_ctx_table,
  output logic                          o_frame_end,
  output logic [CTX_W-1:0]              o_frame_end_ctx,
  output logic                          o_frame_malformed,
  output logic                          o_extra_lines,
  output logic                          o_row_done,
  output row_t                          o_row,
  output logic                          o_bsum_valid,
  input  logic                          i_bsum_ready,
  output logic [SUM_W-1:0]              o_bsum,

  // line buffer writes and release
  output logic                          o_lb_req_valid,
  input  logic                          i_lb_req_ready,
  output lb_req_t                       o_lb_req,
  input  logic [LINESEQ_W-1:0]          i_emit_lines,
  input  logic [LINESEQ_W-1:0]          i_wo_lines,
  input  logic                          i_px_emitted,

  // decimated lines to DRAM
  output logic                          o_dec_req_valid,
  input  logic                          i_dec_req_ready,
  output dma_wr_req_t                   o_dec_req,
  output logic                          o_dec_data_valid,
  input  logic                          i_dec_data_ready,
  output logic [WORD_W-1:0]             o_dec_data
);

endmodule
