// =============================================================================
// vtnr_field_writer.sv : vector-field entry write-back
// =============================================================================

module vtnr_field_writer
  import vtnr_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,

  input  ctx_t [NUM_CTX-1:0]         i_ctx_table,
  input  logic                       i_item_valid,
  output logic                       o_item_ready,
  input  field_item_t                i_item,

  // DMA write requester
  output logic                       o_wr_req_valid,
  input  logic                       i_wr_req_ready,
  output dma_wr_req_t                o_wr_req,
  output logic                       o_wr_data_valid,
  input  logic                       i_wr_data_ready,
  output logic [WORD_W-1:0]          o_wr_data
);

endmodule
