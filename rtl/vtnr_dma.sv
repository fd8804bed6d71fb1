// =============================================================================
// vtnr_dma.sv : AXI4 manager with read and write engines
// =============================================================================

module vtnr_dma
  import vtnr_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // read requesters, data returned in request order per requester
  input  logic        [NUM_RD-1:0]            i_rd_req_valid,
  output logic        [NUM_RD-1:0]            o_rd_req_ready,
  input  dma_rd_req_t [NUM_RD-1:0]            i_rd_req,
  output logic        [NUM_RD-1:0]            o_rd_valid,
  output logic        [WORD_W-1:0]            o_rd_data,
  output logic                                o_rd_last,
  output logic                                o_rd_err,

  // write requesters
  input  logic        [NUM_WR-1:0]            i_wr_req_valid,
  output logic        [NUM_WR-1:0]            o_wr_req_ready,
  input  dma_wr_req_t [NUM_WR-1:0]            i_wr_req,
  input  logic        [NUM_WR-1:0]            i_wr_data_valid,
  output logic        [NUM_WR-1:0]            o_wr_data_ready,
  input  logic        [NUM_WR-1:0][WORD_W-1:0] i_wr_data,

  // sequencer
  output logic                                o_rd_issue,
  output logic        [SLOT_W-1:0]            o_rd_issue_slot,
  output logic                                o_rd_done,
  output logic        [SLOT_W-1:0]            o_rd_done_slot,
  output logic                                o_rd_err_valid,
  output dma_rd_err_t                         o_rd_err_info,
  output logic                                o_wr_ack_valid,
  output dma_wr_ack_t                         o_wr_ack,

  // AXI4 manager
  output logic [AXI_ID_W-1:0]                 o_awid,
  output logic [ADDR_W-1:0]                   o_awaddr,
  output logic [AXI_LEN_W-1:0]                o_awlen,
  output logic [2:0]                          o_awsize,
  output logic [1:0]                          o_awburst,
  output logic                                o_awlock,
  output logic [3:0]                          o_awcache,
  output logic [2:0]                          o_awprot,
  output logic [3:0]                          o_awqos,
  output logic                                o_awvalid,
  input  logic                                i_awready,
  output logic [AXI_DATA_W-1:0]               o_wdata,
  output logic [AXI_STRB_W-1:0]               o_wstrb,
  output logic                                o_wlast,
  output logic                                o_wvalid,
  input  logic                                i_wready,
  input  logic [AXI_ID_W-1:0]                 i_bid,
  input  logic [1:0]                          i_bresp,
  input  logic                                i_bvalid,
  output logic                                o_bready,
  output logic [AXI_ID_W-1:0]                 o_arid,
  output logic [ADDR_W-1:0]                   o_araddr,
  output logic [AXI_LEN_W-1:0]                o_arlen,
  output logic [2:0]                          o_arsize,
  output logic [1:0]                          o_arburst,
  output logic                                o_arlock,
  output logic [3:0]                          o_arcache,
  output logic [2:0]                          o_arprot,
  output logic [3:0]                          o_arqos,
  output logic                                o_arvalid,
  input  logic                                i_arready,
  input  logic [AXI_ID_W-1:0]                 i_rid,
  input  logic [AXI_DATA_W-1:0]               i_rdata,
  input  logic [1:0]                          i_rresp,
  input  logic                                i_rlast,
  input  logic                                i_rvalid,
  output logic                                o_rready
);

endmodule
