// =============================================================================
// vtnr_seq_slots.sv : slot ring holds and commit counters
// =============================================================================

module vtnr_seq_slots
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // allocation at a granted start of frame
    input logic               i_alloc,
    input logic [ SLOT_W-1:0] i_alloc_slot,
    input logic [FRAME_W-1:0] i_alloc_frame,
    input logic [   BY_W-1:0] i_alloc_rows,

    // slots referenced by frames in the block
    input logic [NUM_SLOTS-1:0] i_ref_held,

    // DMA
    input logic                     i_rd_issue,
    input logic        [SLOT_W-1:0] i_rd_issue_slot,
    input logic                     i_rd_done,
    input logic        [SLOT_W-1:0] i_rd_done_slot,
    input logic                     i_wr_ack_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The context tag of an acknowledgement is checked in the sequencer.
    input dma_wr_ack_t              i_wr_ack,
    /* verilator lint_on UNUSEDSIGNAL */

    // slot state
    output logic         [NUM_SLOTS-1:0] o_slot_free,
    output logic         [NUM_SLOTS-1:0] o_writing,
    output logic                         o_reads_idle,
    output slot_commit_t [NUM_SLOTS-1:0] o_slot_commit,

    // write errors
    output logic      o_write_err,
    output err_info_t o_write_err_info
);

  // ===========================================================================
  // Parameters and signals
  // ===========================================================================

  // Issue and completion reports reach the sequencer in different cycles, so
  // a slot can count one burst more than the pool holds for a cycle.
  localparam int unsigned RD_COUNT_MAX = MAX_RD_OUTSTANDING + 1;
  localparam int unsigned RD_COUNT_W = $clog2(RD_COUNT_MAX + 1);

  logic         [NUM_SLOTS-1:0]                 writing_r;
  logic         [NUM_SLOTS-1:0]                 writing_nxt;
  logic         [NUM_SLOTS-1:0][      BY_W-1:0] rows_r;
  logic         [NUM_SLOTS-1:0][   FRAME_W-1:0] frame_r;
  slot_commit_t [NUM_SLOTS-1:0]                 commit_r;
  slot_commit_t [NUM_SLOTS-1:0]                 commit_nxt;
  logic         [NUM_SLOTS-1:0][RD_COUNT_W-1:0] rd_count_r;
  logic         [NUM_SLOTS-1:0][RD_COUNT_W-1:0] rd_count_nxt;
  logic         [NUM_SLOTS-1:0]                 rows_done;
  logic         [NUM_SLOTS-1:0]                 reads_idle;
  err_info_t                                    write_err_info_r;
  logic         [  FRAME_W-1:0]                 ack_frame;

  // ===========================================================================
  // Commit counters
  // ===========================================================================

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_done
    assign rows_done[s] = (commit_r[s].pix_rows == rows_r[s])
      && (commit_r[s].dec_rows == rows_r[s]) && (commit_r[s].field_rows == rows_r[s]);
  end

  always_comb begin
    commit_nxt  = commit_r;
    writing_nxt = writing_r;

    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (writing_r[s] && rows_done[s]) begin
        writing_nxt[s] = 1'b0;
      end

      if (i_wr_ack_valid && (i_wr_ack.slot == SLOT_W'(s))) begin
        if (i_wr_ack.row_last) begin
          case (i_wr_ack.requester)
            2'(WR_STRIP): commit_nxt[s].pix_rows = commit_r[s].pix_rows + 1'b1;
            2'(WR_DEC):   commit_nxt[s].dec_rows = commit_r[s].dec_rows + 1'b1;
            default:      commit_nxt[s].field_rows = commit_r[s].field_rows + 1'b1;
          endcase
        end
        if (i_wr_ack.error) begin
          commit_nxt[s].failed = 1'b1;
          if (i_wr_ack.row < commit_r[s].fail_row) begin
            commit_nxt[s].fail_row = i_wr_ack.row;
          end
        end
      end

      // fail_row starts at the top so that the first error lowers it
      if (i_alloc && (i_alloc_slot == SLOT_W'(s))) begin
        commit_nxt[s].pix_rows   = '0;
        commit_nxt[s].dec_rows   = '0;
        commit_nxt[s].field_rows = '0;
        commit_nxt[s].failed     = 1'b0;
        commit_nxt[s].fail_row   = '1;
        writing_nxt[s]           = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writing_r <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        commit_r[s].pix_rows   <= '0;
        commit_r[s].dec_rows   <= '0;
        commit_r[s].field_rows <= '0;
        commit_r[s].failed     <= 1'b0;
        commit_r[s].fail_row   <= '1;
      end
    end else begin
      writing_r <= writing_nxt;
      commit_r  <= commit_nxt;
    end
  end

  // frame number and block rows of the frame in each slot
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (i_alloc && (i_alloc_slot == SLOT_W'(s))) begin
        rows_r[s]  <= i_alloc_rows;
        frame_r[s] <= i_alloc_frame;
      end
    end
  end

  // ===========================================================================
  // Read bursts in flight
  // ===========================================================================

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      rd_count_nxt[s] = rd_count_r[s];
      case ({
        i_rd_issue && (i_rd_issue_slot == SLOT_W'(s)), i_rd_done && (i_rd_done_slot == SLOT_W'(s))
      })
        2'b10:   rd_count_nxt[s] = rd_count_r[s] + 1'b1;
        2'b01:   rd_count_nxt[s] = rd_count_r[s] - 1'b1;
        default: rd_count_nxt[s] = rd_count_r[s];
      endcase
      reads_idle[s] = (rd_count_r[s] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_count_r <= '0;
    end else begin
      rd_count_r <= rd_count_nxt;
    end
  end

  // ===========================================================================
  // Write errors
  // ===========================================================================

  // frame of the acknowledged slot
  always_comb begin
    ack_frame = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (i_wr_ack.slot == SLOT_W'(s)) begin
        ack_frame = frame_r[s];
      end
    end
  end

  // Every failed response has bit 1 set, so only bit 0 is taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_err_info_r <= '0;
    end else if (i_wr_ack_valid && i_wr_ack.error) begin
      write_err_info_r.frame     <= ack_frame;
      write_err_info_r.ref_index <= '0;
      write_err_info_r.slot      <= i_wr_ack.slot;
      write_err_info_r.resp      <= {1'b1, i_wr_ack.resp[0]};
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_slot_free      = ~writing_r & ~i_ref_held & reads_idle;
  assign o_writing        = writing_r;
  assign o_reads_idle     = &reads_idle;
  assign o_slot_commit    = commit_r;
  assign o_write_err      = i_wr_ack_valid && i_wr_ack.error;
  assign o_write_err_info = write_err_info_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_slot_free[i_alloc_slot]);
  a_alloc_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> i_alloc_slot < SLOT_W'(NUM_SLOTS));
  a_ack_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_ack_valid |-> i_wr_ack.slot < SLOT_W'(NUM_SLOTS) && writing_r[i_wr_ack.slot]
      && !rows_done[i_wr_ack.slot]);
  a_ack_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_ack_valid && i_wr_ack.row_last |->
      i_wr_ack.row == ((i_wr_ack.requester == 2'(WR_STRIP)) ? commit_r[i_wr_ack.slot].pix_rows
        : (i_wr_ack.requester == 2'(WR_DEC)) ? commit_r[i_wr_ack.slot].dec_rows
        : commit_r[i_wr_ack.slot].field_rows));
  a_ack_row_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_ack_valid && i_wr_ack.row_last |->
      ((i_wr_ack.requester == 2'(WR_STRIP)) ? commit_r[i_wr_ack.slot].pix_rows
        : (i_wr_ack.requester == 2'(WR_DEC)) ? commit_r[i_wr_ack.slot].dec_rows
        : commit_r[i_wr_ack.slot].field_rows) < rows_r[i_wr_ack.slot]);
  a_ack_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_ack_valid |-> i_wr_ack.requester < 2'(NUM_WR));
  a_rd_issue_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_issue |-> i_rd_issue_slot < SLOT_W'(NUM_SLOTS));
  a_rd_done_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_done |-> i_rd_done_slot < SLOT_W'(NUM_SLOTS) && (rd_count_r[i_rd_done_slot] != '0
      || (i_rd_issue && i_rd_issue_slot == i_rd_done_slot)));
  a_rd_count_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_issue |-> rd_count_r[i_rd_issue_slot] != RD_COUNT_W'(RD_COUNT_MAX));

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_assert
    a_free_not_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_free[s] |-> !writing_r[s] && !i_ref_held[s] && rd_count_r[s] == '0);
    a_rows_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      writing_r[s] |-> commit_r[s].pix_rows <= rows_r[s] && commit_r[s].dec_rows <= rows_r[s]
        && commit_r[s].field_rows <= rows_r[s]);
  end
`endif

endmodule
