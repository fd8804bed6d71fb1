// =============================================================================
// vtnr_seq_slots_props.sv : slot ownership properties of the slot ring
// =============================================================================

module vtnr_seq_slots_props
  import vtnr_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_alloc,
    input logic        [   SLOT_W-1:0] i_alloc_slot,
    input logic        [  FRAME_W-1:0] i_alloc_frame,
    input logic        [     BY_W-1:0] i_alloc_rows,
    input logic        [NUM_SLOTS-1:0] i_ref_held,
    input logic                        i_rd_issue,
    input logic        [   SLOT_W-1:0] i_rd_issue_slot,
    input logic                        i_rd_done,
    input logic        [   SLOT_W-1:0] i_rd_done_slot,
    input logic                        i_wr_ack_valid,
    input dma_wr_ack_t                 i_wr_ack
);

  localparam int unsigned READS_MAX = MAX_RD_OUTSTANDING + 1;
  localparam int unsigned READS_W = $clog2(READS_MAX + 1);

  logic         [NUM_SLOTS-1:0] o_slot_free;
  logic         [NUM_SLOTS-1:0] o_writing;
  logic                         o_reads_idle;
  slot_commit_t [NUM_SLOTS-1:0] o_slot_commit;
  logic                         o_write_err;
  err_info_t                    o_write_err_info;

  vtnr_seq_slots u_slots (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc         (i_alloc),
      .i_alloc_slot    (i_alloc_slot),
      .i_alloc_frame   (i_alloc_frame),
      .i_alloc_rows    (i_alloc_rows),
      .i_ref_held      (i_ref_held),
      .i_rd_issue      (i_rd_issue),
      .i_rd_issue_slot (i_rd_issue_slot),
      .i_rd_done       (i_rd_done),
      .i_rd_done_slot  (i_rd_done_slot),
      .i_wr_ack_valid  (i_wr_ack_valid),
      .i_wr_ack        (i_wr_ack),
      .o_slot_free     (o_slot_free),
      .o_writing       (o_writing),
      .o_reads_idle    (o_reads_idle),
      .o_slot_commit   (o_slot_commit),
      .o_write_err     (o_write_err),
      .o_write_err_info(o_write_err_info)
  );

  // ===========================================================================
  // Reference of slot owners
  // ===========================================================================

  logic [NUM_SLOTS-1:0]                        alloc_seen_r;
  logic [NUM_SLOTS-1:0][   BY_W-1:0]           model_rows_r;
  logic [NUM_SLOTS-1:0][ NUM_WR-1:0][BY_W-1:0] model_acks_r;
  logic [NUM_SLOTS-1:0][READS_W-1:0]           model_reads_r;
  logic [NUM_SLOTS-1:0][        1:0]           closed_age_r;
  logic [NUM_SLOTS-1:0]                        all_acked;
  logic [NUM_SLOTS-1:0]                        write_open;
  logic [NUM_SLOTS-1:0]                        reads_zero;
  logic [NUM_SLOTS-1:0]                        free_exclusive;
  logic [NUM_SLOTS-1:0]                        write_held;
  logic [NUM_SLOTS-1:0]                        write_released;
  logic                                        alloc_legal;
  logic                                        ack_legal;
  logic                                        rd_issue_legal;
  logic                                        rd_done_legal;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_model
    logic alloc;
    logic ack;
    logic rd_up;
    logic rd_down;

    assign alloc   = i_alloc && (i_alloc_slot == SLOT_W'(s));
    assign ack     = i_wr_ack_valid && i_wr_ack.row_last && (i_wr_ack.slot == SLOT_W'(s));
    assign rd_up   = i_rd_issue && (i_rd_issue_slot == SLOT_W'(s));
    assign rd_down = i_rd_done && (i_rd_done_slot == SLOT_W'(s));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        alloc_seen_r[s]  <= 1'b0;
        model_reads_r[s] <= '0;
        closed_age_r[s]  <= '0;
        model_acks_r[s]  <= '0;
      end else begin
        model_reads_r[s] <= model_reads_r[s] + READS_W'(rd_up) - READS_W'(rd_down);
        if (alloc) begin
          alloc_seen_r[s] <= 1'b1;
          closed_age_r[s] <= '0;
          model_acks_r[s] <= '0;
        end else begin
          if (!write_open[s] && closed_age_r[s] != '1) begin
            closed_age_r[s] <= closed_age_r[s] + 1'b1;
          end
          if (ack) begin
            model_acks_r[s][i_wr_ack.requester] <= model_acks_r[s][i_wr_ack.requester] + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (alloc) begin
        model_rows_r[s] <= i_alloc_rows;
      end
    end

    assign all_acked[s] = (model_acks_r[s][WR_STRIP] == model_rows_r[s]) &&
        (model_acks_r[s][WR_DEC] == model_rows_r[s]) &&
        (model_acks_r[s][WR_FIELD] == model_rows_r[s]);
    assign write_open[s] = alloc_seen_r[s] && !all_acked[s];
    assign reads_zero[s] = (model_reads_r[s] == '0);

    // a slot whose last row was acknowledged stops writing one cycle later
    assign free_exclusive[s] = !o_slot_free[s] ||
        (!write_open[s] && !i_ref_held[s] && reads_zero[s] && !o_writing[s]);
    assign write_held[s] = !write_open[s] || o_writing[s];
    assign write_released[s] = !o_writing[s] || write_open[s] || (closed_age_r[s] == '0);
  end

  // ===========================================================================
  // Input contracts of the sequencer and the DMA
  // ===========================================================================

  assign alloc_legal = !i_alloc || (32'(i_alloc_slot) < NUM_SLOTS && o_slot_free[i_alloc_slot]);
  assign ack_legal = !i_wr_ack_valid ||
      (32'(i_wr_ack.slot) < NUM_SLOTS && 32'(i_wr_ack.requester) < NUM_WR &&
       write_open[i_wr_ack.slot] && (!i_wr_ack.row_last ||
       (i_wr_ack.row == model_acks_r[i_wr_ack.slot][i_wr_ack.requester] &&
        model_acks_r[i_wr_ack.slot][i_wr_ack.requester] != model_rows_r[i_wr_ack.slot])));
  assign rd_issue_legal = !i_rd_issue ||
      (32'(i_rd_issue_slot) < NUM_SLOTS && 32'(model_reads_r[i_rd_issue_slot]) < READS_MAX);
  assign rd_done_legal = !i_rd_done ||
      (32'(i_rd_done_slot) < NUM_SLOTS && (!reads_zero[i_rd_done_slot] ||
       (i_rd_issue && i_rd_issue_slot == i_rd_done_slot)));

  // ===========================================================================
  // Proof form
  // ===========================================================================

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (alloc_legal);
      assume (ack_legal);
      assume (rd_issue_legal);
      assume (rd_done_legal);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      f_free_exclusive : assert (&free_exclusive);
      f_write_held : assert (&write_held);
      f_write_released : assert (&write_released);
      f_reads_idle : assert (o_reads_idle == (&reads_zero));
    end
  end

  // induction helpers
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_helpers
    always_comb begin
      if (i_rst_n) begin
        h_reads : assert (READS_W'(u_slots.rd_count_r[s]) == model_reads_r[s]);
        h_pix_rows : assert (u_slots.commit_r[s].pix_rows == model_acks_r[s][WR_STRIP]);
        h_dec_rows : assert (u_slots.commit_r[s].dec_rows == model_acks_r[s][WR_DEC]);
        h_field_rows : assert (u_slots.commit_r[s].field_rows == model_acks_r[s][WR_FIELD]);
        h_rows : assert (!alloc_seen_r[s] || u_slots.rows_r[s] == model_rows_r[s]);
        h_writing :
        assert (o_writing[s] == (write_open[s] || (alloc_seen_r[s] && closed_age_r[s] == '0)));
        h_reads_max : assert (32'(model_reads_r[s]) <= READS_MAX);
        h_age_open : assert (!write_open[s] || closed_age_r[s] == '0);
        h_unseen : assert (alloc_seen_r[s] || model_acks_r[s] == '0);
        h_acks_rows :
        assert (!alloc_seen_r[s] || (
            model_acks_r[s][WR_STRIP] <= model_rows_r[s] &&
            model_acks_r[s][WR_DEC] <= model_rows_r[s] &&
            model_acks_r[s][WR_FIELD] <= model_rows_r[s]));
      end
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_covers
    always_comb begin
      if (i_rst_n) begin
        c_reuse :
        cover (alloc_seen_r[s] && closed_age_r[s] == 2'd1 && i_alloc &&
            i_alloc_slot == SLOT_W'(s) && model_rows_r[s] == BY_W'(2));
      end
    end
  end
`else

  // ===========================================================================
  // Simulation form
  // ===========================================================================

  int unsigned failures = 0;
  int unsigned slot_reuses = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_alloc && 32'(i_alloc_slot) < NUM_SLOTS && alloc_seen_r[i_alloc_slot]) begin
      slot_reuses <= slot_reuses + 1;
    end
  end

  m_alloc_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_legal)
  else fail("testbench allocated a slot that is not free");

  m_ack_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_legal)
  else fail("testbench acknowledged a write out of order");

  m_rd_issue_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue_legal)
  else fail("testbench issued a read past the limit");

  m_rd_done_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_done_legal)
  else fail("testbench completed a read that was not issued");

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_assert
    a_free_exclusive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_free[s] |-> !write_open[s] && !i_ref_held[s] && reads_zero[s] && !o_writing[s])
    else fail($sformatf("slot %0d free while held", s));

    a_write_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) write_open[s] |-> o_writing[s])
    else fail($sformatf("slot %0d stopped writing with rows missing", s));

    a_write_released :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_seen_r[s] && !write_open[s] && !g_model[s].alloc |=> !o_writing[s])
    else fail($sformatf("slot %0d still writing after its last row", s));
  end

  a_reads_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reads_idle == (&reads_zero))
  else fail("o_reads_idle differs from the reads in flight");

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("ERROR slots time %0t: %s", $time, what);
    end
  endfunction
`endif

endmodule
