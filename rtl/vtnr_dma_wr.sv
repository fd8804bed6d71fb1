// =============================================================================
// vtnr_dma_wr.sv : AXI4 write engine
// =============================================================================

module vtnr_dma_wr
  import vtnr_pkg::*;
  import vtnr_dma_pkg::*;
#(
    parameter int unsigned RESERVE[NUM_WR] = '{default: 2},
    parameter int unsigned CAP[NUM_WR] = '{default: 8}
) (
    input logic i_clk,
    input logic i_rst_n,

    // requesters
    input  logic        [NUM_WR-1:0]             i_req_valid,
    output logic        [NUM_WR-1:0]             o_req_ready,
    input  dma_wr_req_t [NUM_WR-1:0]             i_req,
    input  logic        [NUM_WR-1:0]             i_data_valid,
    output logic        [NUM_WR-1:0]             o_data_ready,
    input  logic        [NUM_WR-1:0][WORD_W-1:0] i_data,

    // request acknowledgement
    output logic        o_ack_valid,
    output dma_wr_ack_t o_ack,

    // AXI4 write channels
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
    output logic                  o_bready
);

  localparam int unsigned COUNT_W = $clog2(MAX_WR_OUTSTANDING + 1);

  // ===========================================================================
  // Request splitters
  // ===========================================================================

  logic         [NUM_WR-1:0]                  cand_valid;
  logic         [NUM_WR-1:0][BEAT_ADDR_W-1:0] cand_addr;
  logic         [NUM_WR-1:0][    BURST_W-1:0] cand_beats;
  logic         [NUM_WR-1:0]                  cand_last;
  dma_wr_side_t [NUM_WR-1:0]                  cand_side;
  logic         [NUM_WR-1:0]                  take;
  logic         [NUM_WR-1:0]                  take_r;

  for (genvar i = 0; i < NUM_WR; i++) begin : g_split
    dma_wr_side_t req_side;

    assign req_side.ctx      = i_req[i].ctx;
    assign req_side.slot     = i_req[i].slot;
    assign req_side.row      = i_req[i].row;
    assign req_side.row_last = i_req[i].row_last;

    vtnr_dma_split #(
        .SIDE_W($bits(dma_wr_side_t))
    ) u_split (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req_valid(i_req_valid[i]),
        .o_req_ready(o_req_ready[i]),
        .i_req_addr (i_req[i].addr),
        .i_req_beats(i_req[i].beats),
        .i_req_side (req_side),
        .o_valid    (cand_valid[i]),
        .i_take     (take_r[i]),
        .o_addr     (cand_addr[i]),
        .o_beats    (cand_beats[i]),
        .o_last     (cand_last[i]),
        .o_side     (cand_side[i])
    );
  end

  // ===========================================================================
  // Outstanding pool and arbitration
  // ===========================================================================

  logic [ NUM_WR-1:0]              allow;
  logic [ NUM_WR-1:0][COUNT_W-1:0] pool_count;
  logic                            grant_valid;
  logic [ NUM_WR-1:0]              grant;
  logic [WR_ID_W-1:0]              grant_id;
  logic                            aw_in_ready;
  logic                            issue;
  logic                            resp;
  logic [WR_ID_W-1:0]              resp_id;

  vtnr_dma_pool #(
      .N      (NUM_WR),
      .TOTAL  (MAX_WR_OUTSTANDING),
      .RESERVE(RESERVE),
      .CAP    (CAP)
  ) u_pool (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_issue   (issue),
      .i_issue_id(grant_id),
      .i_done    (resp),
      .i_done_id (resp_id),
      .o_allow   (allow),
      .o_count   (pool_count)
  );

  vtnr_dma_arb #(
      .N(NUM_WR)
  ) u_arb (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (cand_valid & ~take_r & allow),
      .i_take    (aw_in_ready),
      .o_valid   (grant_valid),
      .o_grant   (grant),
      .o_grant_id(grant_id)
  );

  assign issue = grant_valid && aw_in_ready;
  assign take  = issue ? grant : '0;

  // As on the read side, a split steps one cycle after its grant and sits out
  // of arbitration in that cycle, so the arbiter never drives the address
  // adder of the split. The burst is recorded at the grant.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= '0;
    end else begin
      take_r <= take;
    end
  end

  // ===========================================================================
  // Address channel
  // ===========================================================================

  dma_aw_t aw_in;
  dma_aw_t aw_out;
  logic    aw_valid;
  logic    bready_r;

  // one-hot select of the granted split
  always_comb begin
    aw_in    = '0;
    aw_in.id = grant_id;
    for (int i = 0; i < NUM_WR; i++) begin
      if (grant[i]) begin
        aw_in.addr = cand_addr[i];
        aw_in.len  = BURST_LEN_W'(cand_beats[i] - 1'b1);
      end
    end
  end

  vtnr_dma_slice #(
      .WIDTH($bits(dma_aw_t))
  ) u_aw_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grant_valid),
      .o_ready(aw_in_ready),
      .i_data (aw_in),
      .o_valid(aw_valid),
      .i_ready(i_awready),
      .o_data (aw_out)
  );

  // Valid outputs are gated with the reset so that they are low in the cycle
  // that first samples the reset, before the flops have cleared.
  assign o_awvalid = aw_valid && i_rst_n;
  assign o_awid    = AXI_ID_W'(aw_out.id);
  assign o_awaddr  = {aw_out.addr, BEAT_SHIFT'(0)};
  assign o_awlen   = AXI_LEN_W'(aw_out.len);
  assign o_awsize  = 3'(BEAT_SHIFT);
  assign o_awburst = 2'b01;
  assign o_awlock  = 1'b0;
  assign o_awcache = 4'b0011;
  assign o_awprot  = 3'b000;
  assign o_awqos   = 4'd0;
  assign o_bready  = bready_r;

  // BREADY comes from a flop, so that no path runs from i_rst_n to a port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r <= 1'b0;
    end else begin
      bready_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Data channel
  // ===========================================================================

  // A burst's data is owed from its grant, in grant order, which is also the
  // order of the addresses. The data never waits for AWREADY, because a
  // subordinate may hold AWREADY low until it has seen WVALID.
  dma_w_order_t                                      order_head;
  logic                                              order_valid;
  logic                                              order_ready;
  logic         [$clog2(MAX_WR_OUTSTANDING + 1)-1:0] order_count;
  logic         [                   BURST_LEN_W-1:0] beat_r;
  logic         [                   BURST_LEN_W-1:0] beat_nxt;
  logic                                              w_in_ready;
  logic                                              w_in_valid;
  logic                                              w_take;
  logic                                              w_last;
  logic                                              head_data_valid;
  dma_w_order_t                                      order_in;
  dma_w_t                                            w_in;
  dma_w_t                                            w_out;
  logic                                              w_valid;

  assign order_in.id  = aw_in.id;
  assign order_in.len = aw_in.len;

  vtnr_fifo #(
      .WIDTH($bits(dma_w_order_t)),
      .DEPTH(MAX_WR_OUTSTANDING)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(order_ready),
      .i_data (order_in),
      .o_valid(order_valid),
      .i_ready(w_take && w_last),
      .o_data (order_head),
      .o_count(order_count)
  );

  for (genvar i = 0; i < NUM_WR; i++) begin : g_data_ready
    assign o_data_ready[i] = order_valid && w_in_ready && (order_head.id == WR_ID_W'(i));
  end

  // requester of the head burst
  always_comb begin
    head_data_valid = 1'b0;
    w_in.data       = '0;
    for (int i = 0; i < NUM_WR; i++) begin
      if (order_head.id == WR_ID_W'(i)) begin
        head_data_valid = i_data_valid[i];
        w_in.data       = i_data[i];
      end
    end
  end

  assign w_in_valid = order_valid && head_data_valid;
  assign w_take     = w_in_valid && w_in_ready;
  assign w_last     = (beat_r == order_head.len);
  assign w_in.last  = w_last;

  always_comb begin
    beat_nxt = beat_r;
    if (w_take) begin
      beat_nxt = w_last ? '0 : beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else begin
      beat_r <= beat_nxt;
    end
  end

  vtnr_dma_slice #(
      .WIDTH($bits(dma_w_t))
  ) u_w_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_in_valid),
      .o_ready(w_in_ready),
      .i_data (w_in),
      .o_valid(w_valid),
      .i_ready(i_wready),
      .o_data (w_out)
  );

  assign o_wvalid = w_valid && i_rst_n;
  assign o_wdata  = w_out.data;
  assign o_wlast  = w_out.last;
  assign o_wstrb  = '1;

  // ===========================================================================
  // Burst tracking per ID
  // ===========================================================================

  logic          [NUM_WR-1:0] track_valid;
  logic          [NUM_WR-1:0] track_ready;
  dma_wr_burst_t [NUM_WR-1:0] track_head;
  logic          [NUM_WR-1:0] resp_hit;

  for (genvar i = 0; i < NUM_WR; i++) begin : g_track
    localparam int unsigned DEPTH = CAP[i];

    dma_wr_burst_t                         burst;
    logic          [$clog2(DEPTH + 1)-1:0] count;

    assign burst.last = cand_last[i];
    assign burst.side = cand_side[i];

    vtnr_fifo #(
        .WIDTH($bits(dma_wr_burst_t)),
        .DEPTH(DEPTH)
    ) u_track (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(take[i]),
        .o_ready(track_ready[i]),
        .i_data (burst),
        .o_valid(track_valid[i]),
        .i_ready(resp_hit[i]),
        .o_data (track_head[i]),
        .o_count(count)
    );
  end

  // ===========================================================================
  // Responses and acknowledgements
  // ===========================================================================

  logic                            resp_err;
  dma_wr_burst_t                   head;
  logic                            head_failed;
  logic          [NUM_WR-1:0]      failed_r;  // an earlier burst of the request failed
  logic          [NUM_WR-1:0][1:0] failed_resp_r;  // response of that burst
  logic          [       1:0]      head_failed_resp;
  logic                            ack_valid_r;
  dma_wr_ack_t                     ack_r;

  // responses of an ID with nothing outstanding are dropped
  for (genvar i = 0; i < NUM_WR; i++) begin : g_hit
    assign resp_hit[i] = i_bvalid && (i_bid == AXI_ID_W'(i)) && track_valid[i];
  end

  assign resp     = |resp_hit;
  assign resp_err = i_bresp[1];  // SLVERR or DECERR

  always_comb begin
    head             = '0;
    head_failed      = 1'b0;
    head_failed_resp = RESP_OKAY;
    resp_id          = '0;
    for (int i = 0; i < NUM_WR; i++) begin
      if (resp_hit[i]) begin
        head             = track_head[i];
        head_failed      = failed_r[i];
        head_failed_resp = failed_resp_r[i];
        resp_id          = WR_ID_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_r    <= '0;
      ack_valid_r <= 1'b0;
    end else begin
      ack_valid_r <= resp && head.last;
      for (int i = 0; i < NUM_WR; i++) begin
        if (resp_hit[i]) begin
          failed_r[i] <= !track_head[i].last && (failed_r[i] || resp_err);
        end
      end
    end
  end

  // the first failed response of a request is the one reported
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_WR; i++) begin
      if (resp_hit[i] && !failed_r[i]) begin
        failed_resp_r[i] <= i_bresp;
      end
    end
  end

  // acknowledgement fields, not reset
  always_ff @(posedge i_clk) begin
    if (resp && head.last) begin
      ack_r.requester <= $bits(ack_r.requester)'(resp_id);
      ack_r.slot      <= head.side.slot;
      ack_r.ctx       <= head.side.ctx;
      ack_r.row       <= head.side.row;
      ack_r.row_last  <= head.side.row_last;
      ack_r.error     <= head_failed || resp_err;
      ack_r.resp      <= head_failed ? head_failed_resp : resp_err ? i_bresp : RESP_OKAY;
    end
  end

  assign o_ack_valid = ack_valid_r && i_rst_n;
  assign o_ack       = ack_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // bursts granted whose data has not all been sent, seen at the port
  int unsigned w_owed;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_owed <= 0;
    end else begin
      w_owed <= w_owed + (issue ? 1 : 0) - ((o_wvalid && i_wready && o_wlast) ? 1 : 0);
    end
  end

  for (genvar i = 0; i < NUM_WR; i++) begin : g_assert
    a_track_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take[i] |-> track_ready[i]);
    a_no_grant_while_stepping :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take_r[i] |-> !take[i]);
    a_track_matches_pool :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(g_track[i].count) == 32'(pool_count[i]));
  end

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awid
  ) && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wlast
  ));
  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid |-> 32'(o_awaddr[PAGE_BITS-1:0]) + (32'(o_awlen) + 1) * BEAT_BYTES
        <= 32'(1) << PAGE_BITS);
  a_aw_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid |-> o_awlen < AXI_LEN_W'(MAX_BURST_BEATS));
  a_w_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wvalid |-> w_owed != 0);
  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> order_ready);
  a_order_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(order_count) <= MAX_WR_OUTSTANDING);
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid |-> i_bid < AXI_ID_W'(NUM_WR) && ((track_valid >> i_bid) & NUM_WR'(1)) != '0);

  // The head burst never waits for its data, because every requester offers a
  // request only with all of its beats in its data FIFO. The DMA unit
  // testbench leaves gaps in write data on purpose and runs with +wr_data_gaps.
  bit data_gaps;

  initial data_gaps = $test$plusargs("wr_data_gaps");

  a_w_no_data_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || data_gaps)
    order_valid |-> head_data_valid);
`endif

endmodule
