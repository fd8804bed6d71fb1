// =============================================================================
// vtnr_dma.sv : AXI4 manager with read and write engines
// =============================================================================

module vtnr_dma
  import vtnr_pkg::*;
  import vtnr_dma_pkg::*;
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

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  typedef struct {
    longint unsigned addr;  // next beat address
    int unsigned     left;  // beats not yet addressed
  } open_request_t;

  localparam int unsigned SLICE_DEPTH = 2;  // bursts a valid/ready slice can hold

  open_request_t                          rd_open          [NUM_RD] [$];
  open_request_t                          wr_open          [NUM_WR] [$];
  logic          [NUM_RD-1:0][ADDR_W-1:0] rd_next_addr;
  int unsigned                            rd_left          [NUM_RD];
  logic          [NUM_WR-1:0][ADDR_W-1:0] wr_next_addr;
  int unsigned                            wr_left          [NUM_WR];
  int unsigned                            wr_unacked       [NUM_WR];
  int unsigned                            wr_bursts_open   [NUM_WR];
  int unsigned                            rd_axi_open;
  int unsigned                            rd_axi_open_q;
  int unsigned                            rd_reported_open;
  int unsigned                            wr_axi_open;
  int unsigned                            aw_lens          [     $];
  int unsigned                            w_lens           [     $];
  int unsigned                            w_beats;
  int unsigned                            rd_pool_sum;
  int unsigned                            wr_pool_sum;
  logic                                   w_length_ok;

  function automatic void take_burst(ref open_request_t open[$], input int unsigned beats);
    if (open.size() == 0) return;
    open[0].addr += longint'(beats) * BEAT_BYTES;
    open[0].left = (open[0].left > beats) ? open[0].left - beats : 0;
    if (open[0].left == 0) void'(open.pop_front());
  endfunction

  // requests, bursts and beats seen on the ports
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_RD; i++) rd_open[i].delete();
      for (int i = 0; i < NUM_WR; i++) begin
        wr_open[i].delete();
        wr_unacked[i]     <= 0;
        wr_bursts_open[i] <= 0;
      end
      aw_lens.delete();
      w_lens.delete();
      w_beats          <= 0;
      rd_axi_open      <= 0;
      rd_axi_open_q    <= 0;
      rd_reported_open <= 0;
      wr_axi_open      <= 0;
      w_length_ok      <= 1'b1;
    end else begin
      int unsigned rd_open_now;
      rd_open_now = rd_axi_open;

      // addresses against the oldest open request of their ID
      if (o_arvalid && i_arready && o_arid < AXI_ID_W'(NUM_RD))
        take_burst(rd_open[RD_ID_W'(o_arid)], 32'(o_arlen) + 1);
      if (o_awvalid && i_awready && o_awid < AXI_ID_W'(NUM_WR))
        take_burst(wr_open[WR_ID_W'(o_awid)], 32'(o_awlen) + 1);
      for (int i = 0; i < NUM_RD; i++)
      if (i_rd_req_valid[i] && o_rd_req_ready[i])
        rd_open[i].push_back('{addr: longint'(i_rd_req[i].addr), left: 32'(i_rd_req[i].beats)});
      for (int i = 0; i < NUM_WR; i++) begin
        int unsigned unacked;
        if (i_wr_req_valid[i] && o_wr_req_ready[i])
          wr_open[i].push_back('{addr: longint'(i_wr_req[i].addr), left: 32'(i_wr_req[i].beats)});
        unacked = wr_unacked[i];
        if (i_wr_req_valid[i] && o_wr_req_ready[i]) unacked++;
        if (o_wr_ack_valid && 32'(o_wr_ack.requester) == i && unacked != 0) unacked--;
        wr_unacked[i] <= unacked;
        wr_bursts_open[i] <= wr_bursts_open[i]
            + ((o_awvalid && i_awready && o_awid == AXI_ID_W'(i)) ? 1 : 0)
            - ((i_bvalid && o_bready && i_bid == AXI_ID_W'(i) && wr_bursts_open[i] != 0) ? 1 : 0);
      end

      // bursts in flight on the read port and as reported to the sequencer
      if (o_arvalid && i_arready) rd_open_now++;
      if (i_rvalid && o_rready && i_rlast && i_rid < AXI_ID_W'(NUM_RD) && rd_open_now != 0)
        rd_open_now--;
      rd_axi_open <= rd_open_now;
      rd_axi_open_q <= rd_axi_open;
      rd_reported_open <= rd_reported_open + (o_rd_issue ? 1 : 0) - (o_rd_done ? 1 : 0);
      wr_axi_open      <= wr_axi_open + ((o_awvalid && i_awready) ? 1 : 0)
          - ((i_bvalid && o_bready && i_bid < AXI_ID_W'(NUM_WR) && wr_axi_open != 0) ? 1 : 0);

      // W bursts against the AW lengths, in the one order both channels keep
      if (o_awvalid && i_awready) aw_lens.push_back(32'(o_awlen) + 1);
      if (o_wvalid && i_wready) begin
        if (o_wlast) begin
          w_lens.push_back(w_beats + 1);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      while (aw_lens.size() != 0 && w_lens.size() != 0) begin
        if (aw_lens.pop_front() != w_lens.pop_front()) w_length_ok <= 1'b0;
      end
    end

    for (int i = 0; i < NUM_RD; i++) begin
      rd_next_addr[i] <= (rd_open[i].size() != 0) ? ADDR_W'(rd_open[i][0].addr) : '0;
      rd_left[i]      <= (rd_open[i].size() != 0) ? rd_open[i][0].left : 0;
    end
    for (int i = 0; i < NUM_WR; i++) begin
      wr_next_addr[i] <= (wr_open[i].size() != 0) ? ADDR_W'(wr_open[i][0].addr) : '0;
      wr_left[i]      <= (wr_open[i].size() != 0) ? wr_open[i][0].left : 0;
    end
  end

  always_comb begin
    rd_pool_sum = 0;
    wr_pool_sum = 0;
    for (int i = 0; i < NUM_RD; i++) rd_pool_sum += 32'(u_rd.pool_count[i]);
    for (int i = 0; i < NUM_WR; i++) wr_pool_sum += 32'(u_wr.pool_count[i]);
  end

  // requests held until taken
  for (genvar i = 0; i < NUM_RD; i++) begin : g_rd_assert
    a_rd_req_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_req_valid[i] && !o_rd_req_ready[i] |=> i_rd_req_valid[i] && $stable(
        i_rd_req[i]
    ));
  end

  for (genvar i = 0; i < NUM_WR; i++) begin : g_wr_assert
    a_wr_req_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_req_valid[i] && !o_wr_req_ready[i] |=> i_wr_req_valid[i] && $stable(
        i_wr_req[i]
    ));
    a_wr_data_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_data_valid[i] && !o_wr_data_ready[i] |=> i_wr_data_valid[i] && $stable(
        i_wr_data[i]
    ));
    a_wr_ack_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_ack_valid && 32'(o_wr_ack.requester) == i |-> wr_unacked[i] != 0);
    a_b_after_aw :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bvalid && i_bid == AXI_ID_W'(i) |-> wr_bursts_open[i] != 0);
  end

  // one write data grant at a time
  a_wr_data_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wr_data_ready));

  // IDs name their requester, and bursts continue its oldest request
  a_ar_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid |-> o_arid < AXI_ID_W'(NUM_RD) && rd_left[RD_ID_W'(o_arid)] >= 32'(o_arlen) + 1
      && rd_next_addr[RD_ID_W'(o_arid)] == o_araddr);
  a_aw_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid |-> o_awid < AXI_ID_W'(NUM_WR) && wr_left[WR_ID_W'(o_awid)] >= 32'(o_awlen) + 1
      && wr_next_addr[WR_ID_W'(o_awid)] == o_awaddr);

  // read pool against the bursts issued and completed
  a_rd_pool_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_pool_sum >= rd_axi_open && rd_pool_sum <= rd_axi_open + SLICE_DEPTH);
  a_rd_reports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_reported_open == rd_axi_open_q);
  a_rd_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_axi_open <= MAX_RD_OUTSTANDING && rd_pool_sum <= MAX_RD_OUTSTANDING);

  // write bursts addressed against those answered
  a_wr_pool_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_pool_sum >= wr_axi_open && wr_pool_sum <= wr_axi_open + SLICE_DEPTH);
  a_wr_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_axi_open <= MAX_WR_OUTSTANDING && wr_pool_sum <= MAX_WR_OUTSTANDING);

  // W beats of every burst equal its AWLEN plus one
  a_w_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_length_ok);
`endif

endmodule
