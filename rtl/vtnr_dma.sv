// =============================================================================
// vtnr_dma.sv : AXI4 manager with read and write engines
// =============================================================================

module vtnr_dma
  import vtnr_pkg::*;
#(
    parameter int unsigned RD_RESERVE[NUM_RD] = '{default: 2},
    parameter int unsigned RD_CAP[NUM_RD] = '{default: 16},
    parameter int unsigned WR_RESERVE[NUM_WR] = '{default: 2},
    parameter int unsigned WR_CAP[NUM_WR] = '{default: 8}
) (
    input logic i_clk,
    input logic i_rst_n,

    // read requesters, data returned in request order per requester
    input  logic        [NUM_RD-1:0] i_rd_req_valid,
    output logic        [NUM_RD-1:0] o_rd_req_ready,
    input  dma_rd_req_t [NUM_RD-1:0] i_rd_req,
    output logic        [NUM_RD-1:0] o_rd_valid,
    output logic        [WORD_W-1:0] o_rd_data,
    output logic                     o_rd_last,
    output logic                     o_rd_err,

    // write requesters
    input  logic        [NUM_WR-1:0]             i_wr_req_valid,
    output logic        [NUM_WR-1:0]             o_wr_req_ready,
    input  dma_wr_req_t [NUM_WR-1:0]             i_wr_req,
    input  logic        [NUM_WR-1:0]             i_wr_data_valid,
    output logic        [NUM_WR-1:0]             o_wr_data_ready,
    input  logic        [NUM_WR-1:0][WORD_W-1:0] i_wr_data,

    // sequencer
    output logic                     o_rd_issue,
    output logic        [SLOT_W-1:0] o_rd_issue_slot,
    output logic                     o_rd_done,
    output logic        [SLOT_W-1:0] o_rd_done_slot,
    output logic                     o_rd_err_valid,
    output dma_rd_err_t              o_rd_err_info,
    output logic                     o_wr_ack_valid,
    output dma_wr_ack_t              o_wr_ack,

    // AXI4 manager
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [    ADDR_W-1:0] o_awaddr,
    output logic [ AXI_LEN_W-1:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic                  o_awlock,
    output logic [           3:0] o_awcache,
    output logic [           2:0] o_awprot,
    output logic [           3:0] o_awqos,
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    output logic                  o_wvalid,
    input  logic                  i_wready,
    input  logic [  AXI_ID_W-1:0] i_bid,
    input  logic [           1:0] i_bresp,
    input  logic                  i_bvalid,
    output logic                  o_bready,
    output logic [  AXI_ID_W-1:0] o_arid,
    output logic [    ADDR_W-1:0] o_araddr,
    output logic [ AXI_LEN_W-1:0] o_arlen,
    output logic [           2:0] o_arsize,
    output logic [           1:0] o_arburst,
    output logic                  o_arlock,
    output logic [           3:0] o_arcache,
    output logic [           2:0] o_arprot,
    output logic [           3:0] o_arqos,
    output logic                  o_arvalid,
    input  logic                  i_arready,
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast,
    input  logic                  i_rvalid,
    output logic                  o_rready
);

  // ===========================================================================
  // Read engine
  // ===========================================================================

  vtnr_dma_rd #(
      .RESERVE(RD_RESERVE),
      .CAP    (RD_CAP)
  ) u_rd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (i_rd_req_valid),
      .o_req_ready (o_rd_req_ready),
      .i_req       (i_rd_req),
      .o_rd_valid  (o_rd_valid),
      .o_rd_data   (o_rd_data),
      .o_rd_last   (o_rd_last),
      .o_rd_err    (o_rd_err),
      .o_issue     (o_rd_issue),
      .o_issue_slot(o_rd_issue_slot),
      .o_done      (o_rd_done),
      .o_done_slot (o_rd_done_slot),
      .o_err_valid (o_rd_err_valid),
      .o_err_info  (o_rd_err_info),
      .o_arid      (o_arid),
      .o_araddr    (o_araddr),
      .o_arlen     (o_arlen),
      .o_arsize    (o_arsize),
      .o_arburst   (o_arburst),
      .o_arlock    (o_arlock),
      .o_arcache   (o_arcache),
      .o_arprot    (o_arprot),
      .o_arqos     (o_arqos),
      .o_arvalid   (o_arvalid),
      .i_arready   (i_arready),
      .i_rid       (i_rid),
      .i_rdata     (i_rdata),
      .i_rresp     (i_rresp),
      .i_rlast     (i_rlast),
      .i_rvalid    (i_rvalid),
      .o_rready    (o_rready)
  );

  // ===========================================================================
  // Write engine
  // ===========================================================================

  vtnr_dma_wr #(
      .RESERVE(WR_RESERVE),
      .CAP    (WR_CAP)
  ) u_wr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (i_wr_req_valid),
      .o_req_ready (o_wr_req_ready),
      .i_req       (i_wr_req),
      .i_data_valid(i_wr_data_valid),
      .o_data_ready(o_wr_data_ready),
      .i_data      (i_wr_data),
      .o_ack_valid (o_wr_ack_valid),
      .o_ack       (o_wr_ack),
      .o_awid      (o_awid),
      .o_awaddr    (o_awaddr),
      .o_awlen     (o_awlen),
      .o_awsize    (o_awsize),
      .o_awburst   (o_awburst),
      .o_awlock    (o_awlock),
      .o_awcache   (o_awcache),
      .o_awprot    (o_awprot),
      .o_awqos     (o_awqos),
      .o_awvalid   (o_awvalid),
      .i_awready   (i_awready),
      .o_wdata     (o_wdata),
      .o_wstrb     (o_wstrb),
      .o_wlast     (o_wlast),
      .o_wvalid    (o_wvalid),
      .i_wready    (i_wready),
      .i_bid       (i_bid),
      .i_bresp     (i_bresp),
      .i_bvalid    (i_bvalid),
      .o_bready    (o_bready)
  );

endmodule
