// =============================================================================
// vtnr_writeout.sv : history write-out of block rows in strip layout
// =============================================================================

module vtnr_writeout
  import vtnr_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,

  input  ctx_t [NUM_CTX-1:0]         i_ctx_table,
  input  logic                       i_row_done,
  input  row_t                       i_row,

  // line buffer reads
  output logic                       o_lb_req_valid,
  input  logic                       i_lb_req_ready,
  output lb_req_t                    o_lb_req,
  input  logic                       i_lb_rsp_valid,
  input  logic [WORD_W-1:0]          i_lb_rsp_data,

  output wo_progress_t               o_progress,
  output logic [LINESEQ_W-1:0]       o_lines_released,

  // DMA write requester
  output logic                       o_wr_req_valid,
  input  logic                       i_wr_req_ready,
  output dma_wr_req_t                o_wr_req,
  output logic                       o_wr_data_valid,
  input  logic                       i_wr_data_ready,
  output logic [WORD_W-1:0]          o_wr_data
);

endmodule
