// =============================================================================
// vtnr_dma_rd.sv : AXI4 read engine
// =============================================================================

module vtnr_dma_rd
  import vtnr_pkg::*;
  import vtnr_dma_pkg::*;
#(
    parameter int unsigned RESERVE[NUM_RD] = '{default: 2},
    parameter int unsigned CAP[NUM_RD] = '{default: 16}
) (
    input logic i_clk,
    input logic i_rst_n,

    // requesters
    input  logic        [NUM_RD-1:0] i_req_valid,
    output logic        [NUM_RD-1:0] o_req_ready,
    input  dma_rd_req_t [NUM_RD-1:0] i_req,
    output logic        [NUM_RD-1:0] o_rd_valid,
    output logic        [WORD_W-1:0] o_rd_data,
    output logic                     o_rd_last,
    output logic                     o_rd_err,

    // burst reports
    output logic                     o_issue,
    output logic        [SLOT_W-1:0] o_issue_slot,
    output logic                     o_done,
    output logic        [SLOT_W-1:0] o_done_slot,
    output logic                     o_err_valid,
    output dma_rd_err_t              o_err_info,

    // AXI4 read channels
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

  localparam int unsigned COUNT_W = $clog2(MAX_RD_OUTSTANDING + 1);

  // ===========================================================================
  // Request splitters
  // ===========================================================================

  logic         [NUM_RD-1:0]                  cand_valid;
  logic         [NUM_RD-1:0][BEAT_ADDR_W-1:0] cand_addr;
  logic         [NUM_RD-1:0][    BURST_W-1:0] cand_beats;
  logic         [NUM_RD-1:0]                  cand_last;
  dma_rd_side_t [NUM_RD-1:0]                  cand_side;
  logic         [NUM_RD-1:0]                  take;
  logic         [NUM_RD-1:0]                  take_r;

  for (genvar i = 0; i < NUM_RD; i++) begin : g_split
    dma_rd_side_t req_side;

    assign req_side.ctx   = i_req[i].ctx;
    assign req_side.frame = i_req[i].frame;
    assign req_side.slot  = i_req[i].slot;

    vtnr_dma_split #(
        .SIDE_W($bits(dma_rd_side_t))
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

  logic [ NUM_RD-1:0]              allow;
  logic [ NUM_RD-1:0][COUNT_W-1:0] pool_count;
  logic                            grant_valid;
  logic [ NUM_RD-1:0]              grant;
  logic [RD_ID_W-1:0]              grant_id;
  logic                            ar_in_ready;
  logic                            issue;
  logic                            burst_end;
  logic [RD_ID_W-1:0]              burst_end_id;

  vtnr_dma_pool #(
      .N      (NUM_RD),
      .TOTAL  (MAX_RD_OUTSTANDING),
      .RESERVE(RESERVE),
      .CAP    (CAP)
  ) u_pool (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_issue   (issue),
      .i_issue_id(grant_id),
      .i_done    (burst_end),
      .i_done_id (burst_end_id),
      .o_allow   (allow),
      .o_count   (pool_count)
  );

  vtnr_dma_arb #(
      .N(NUM_RD)
  ) u_arb (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (cand_valid & ~take_r & allow),
      .i_take    (ar_in_ready),
      .o_valid   (grant_valid),
      .o_grant   (grant),
      .o_grant_id(grant_id)
  );

  assign issue = grant_valid && ar_in_ready;
  assign take  = issue ? grant : '0;

  // A split steps to its next burst one cycle after the grant and sits out of
  // arbitration in that cycle. This keeps the pool and the arbiter off the
  // address adder of the split. The burst is recorded at the grant.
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

  dma_ar_t ar_in;
  dma_ar_t ar_out;
  logic    ar_valid;
  logic    rready_r;

  // one-hot select of the granted split
  always_comb begin
    ar_in    = '0;
    ar_in.id = grant_id;
    for (int i = 0; i < NUM_RD; i++) begin
      if (grant[i]) begin
        ar_in.addr = cand_addr[i];
        ar_in.len  = BURST_LEN_W'(cand_beats[i] - 1'b1);
        ar_in.slot = cand_side[i].slot;
      end
    end
  end

  vtnr_dma_slice #(
      .WIDTH($bits(dma_ar_t))
  ) u_ar_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grant_valid),
      .o_ready(ar_in_ready),
      .i_data (ar_in),
      .o_valid(ar_valid),
      .i_ready(i_arready),
      .o_data (ar_out)
  );

  // Valid outputs are gated with the reset so that they are low in the cycle
  // that first samples the reset, before the flops have cleared.
  assign o_arvalid = ar_valid && i_rst_n;
  assign o_arid    = AXI_ID_W'(ar_out.id);
  assign o_araddr  = {ar_out.addr, BEAT_SHIFT'(0)};
  assign o_arlen   = AXI_LEN_W'(ar_out.len);
  assign o_arsize  = 3'(BEAT_SHIFT);
  assign o_arburst = 2'b01;
  assign o_arlock  = 1'b0;
  assign o_arcache = 4'b0011;
  assign o_arprot  = 3'b000;
  assign o_arqos   = 4'd0;
  assign o_rready  = rready_r;

  // RREADY comes from a flop, so that no path runs from i_rst_n to a port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r <= 1'b0;
    end else begin
      rready_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Burst tracking per ID
  // ===========================================================================

  logic          [NUM_RD-1:0] track_valid;
  logic          [NUM_RD-1:0] track_ready;
  dma_rd_burst_t [NUM_RD-1:0] track_head;
  logic          [NUM_RD-1:0] beat_hit;

  // A burst is recorded in its tracker one cycle after its grant, from a
  // register, so the arbiter's priority logic does not reach the tracker.
  // Read data follows the address slice, so it never arrives before then.
  for (genvar i = 0; i < NUM_RD; i++) begin : g_track
    localparam int unsigned DEPTH = CAP[i];

    dma_rd_burst_t                         burst;
    dma_rd_burst_t                         burst_r;
    logic          [$clog2(DEPTH + 1)-1:0] count;

    assign burst.last = cand_last[i];
    assign burst.side = cand_side[i];

    always_ff @(posedge i_clk) begin
      if (take[i]) begin
        burst_r <= burst;
      end
    end

    vtnr_fifo #(
        .WIDTH($bits(dma_rd_burst_t)),
        .DEPTH(DEPTH)
    ) u_track (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(take_r[i]),
        .o_ready(track_ready[i]),
        .i_data (burst_r),
        .o_valid(track_valid[i]),
        .i_ready(beat_hit[i] && i_rlast),
        .o_data (track_head[i]),
        .o_count(count)
    );
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic                            beat;
  logic                            beat_err;
  dma_rd_burst_t                   head;
  logic                            head_failed;
  logic          [       1:0]      head_resp;
  logic          [NUM_RD-1:0]      failed_r;  // an earlier beat of the burst failed
  logic          [NUM_RD-1:0][1:0] fail_resp_r;
  logic          [NUM_RD-1:0]      rd_valid_r;
  logic                            rd_last_r;
  logic                            rd_err_r;
  logic          [WORD_W-1:0]      rd_data_r;
  logic                            done_r;
  logic          [SLOT_W-1:0]      done_slot_r;
  logic                            err_valid_r;
  dma_rd_err_t                     err_info_r;

  // beats of an ID with nothing outstanding are dropped
  for (genvar i = 0; i < NUM_RD; i++) begin : g_hit
    assign beat_hit[i] = i_rvalid && (i_rid == AXI_ID_W'(i)) && track_valid[i];
  end

  assign beat     = |beat_hit;
  assign beat_err = i_rresp[1];  // SLVERR or DECERR

  always_comb begin
    head         = '0;
    head_failed  = 1'b0;
    head_resp    = 2'b00;
    burst_end_id = '0;
    for (int i = 0; i < NUM_RD; i++) begin
      if (beat_hit[i]) begin
        head         = track_head[i];
        head_failed  = failed_r[i];
        head_resp    = fail_resp_r[i];
        burst_end_id = RD_ID_W'(i);
      end
    end
  end

  assign burst_end = beat && i_rlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_r    <= '0;
      rd_valid_r  <= '0;
      rd_last_r   <= 1'b0;
      rd_err_r    <= 1'b0;
      done_r      <= 1'b0;
      err_valid_r <= 1'b0;
    end else begin
      rd_valid_r  <= beat_hit;
      rd_last_r   <= burst_end && head.last;
      rd_err_r    <= beat && beat_err;
      done_r      <= burst_end;
      err_valid_r <= burst_end && (head_failed || beat_err);
      for (int i = 0; i < NUM_RD; i++) begin
        if (beat_hit[i] && i_rlast) begin
          failed_r[i] <= 1'b0;
        end else if (beat_hit[i] && beat_err) begin
          failed_r[i] <= 1'b1;
        end
      end
    end
  end

  // Data and report fields, not reset. The data is taken on any beat, since
  // the requesters read it only with their own valid, and this keeps the ID
  // match off the enable of the whole word.
  always_ff @(posedge i_clk) begin
    if (i_rvalid) begin
      rd_data_r <= i_rdata;
    end
    if (burst_end) begin
      done_slot_r          <= head.side.slot;
      err_info_r.ctx       <= head.side.ctx;
      err_info_r.frame     <= head.side.frame;
      err_info_r.requester <= burst_end_id;
      err_info_r.slot      <= head.side.slot;
      err_info_r.resp      <= head_failed ? head_resp : i_rresp;
    end
    for (int i = 0; i < NUM_RD; i++) begin
      if (beat_hit[i] && beat_err && !failed_r[i]) begin
        fail_resp_r[i] <= i_rresp;
      end
    end
  end

  assign o_rd_valid  = i_rst_n ? rd_valid_r : '0;
  assign o_rd_data   = rd_data_r;
  assign o_rd_last   = rd_last_r;
  assign o_rd_err    = rd_err_r;
  assign o_done      = done_r && i_rst_n;
  assign o_done_slot = done_slot_r;
  assign o_err_valid = err_valid_r && i_rst_n;
  assign o_err_info  = err_info_r;

  // ===========================================================================
  // Issue report
  // ===========================================================================

  logic              issue_r;
  logic [SLOT_W-1:0] issue_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
    end else begin
      issue_r <= ar_valid && i_arready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_valid && i_arready) begin
      issue_slot_r <= ar_out.slot;
    end
  end

  assign o_issue      = issue_r && i_rst_n;
  assign o_issue_slot = issue_slot_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // beats left of every accepted request, per requester, in request order
  int unsigned model_left[NUM_RD][$];
  logic [NUM_RD-1:0] model_end;
  logic [NUM_RD-1:0] model_busy;

  always @(posedge i_clk) begin
    int unsigned left;
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_RD; i++) begin
        model_left[i].delete();
      end
    end else begin
      for (int i = 0; i < NUM_RD; i++) begin
        if (o_rd_valid[i] && model_left[i].size() != 0) begin
          left = model_left[i].pop_front();
          if (left > 1) begin
            model_left[i].push_front(left - 1);
          end
        end
        if (i_req_valid[i] && o_req_ready[i]) begin
          model_left[i].push_back(32'(i_req[i].beats));
        end
      end
    end
    for (int i = 0; i < NUM_RD; i++) begin
      model_busy[i] <= model_left[i].size() != 0;
      model_end[i]  <= model_left[i].size() != 0 && model_left[i][0] == 1;
    end
  end

  for (genvar i = 0; i < NUM_RD; i++) begin : g_assert
    a_last_at_request_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid[i] |-> model_busy[i] && o_rd_last == model_end[i]);
    a_track_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take_r[i] |-> track_ready[i]);
    a_no_grant_while_stepping :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take_r[i] |-> !take[i]);
    a_track_matches_pool :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(g_track[i].count) + 32'(take_r[i]) == 32'(pool_count[i]));
  end

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_arid
  ) && $stable(
      o_araddr
  ) && $stable(
      o_arlen
  ));
  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid |-> 32'(o_araddr[PAGE_BITS-1:0]) + (32'(o_arlen) + 1) * BEAT_BYTES
        <= 32'(1) << PAGE_BITS);
  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid |-> o_arlen < AXI_LEN_W'(MAX_BURST_BEATS));
  a_rd_valid_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_valid));
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid |-> i_rid < AXI_ID_W'(NUM_RD) && ((track_valid >> i_rid) & NUM_RD'(1)) != '0);
`endif

endmodule
