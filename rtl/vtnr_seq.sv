// =============================================================================
// vtnr_seq.sv : frame sequencer, contexts and history list
// =============================================================================

module vtnr_seq
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // registers
    input  cfg_t                       i_cfg,
    input  logic                       i_enable,
    input  logic                       i_commit_pending,
    input  logic                       i_flush_pending,
    output logic                       o_commit_taken,
    output logic                       o_commit_refused,
    output logic                       o_flush_taken,
    output logic      [NUM_EVENTS-1:0] o_events,
    output logic                       o_active,
    output logic      [   FRAME_W-1:0] o_frame_count,
    output err_info_t                  o_read_err_info,
    output err_info_t                  o_write_err_info,

    // input stage
    input  logic               i_sof_req,
    input  logic [STEER_W-1:0] i_sof_steer,
    output logic               o_sof_grant,
    output logic [  CTX_W-1:0] o_sof_ctx,
    input  logic               i_frame_end,
    input  logic [  CTX_W-1:0] i_frame_end_ctx,
    input  logic               i_frame_malformed,
    input  logic               i_extra_lines,
    input  logic               i_row_done,
    input  row_t               i_row,
    input  logic               i_bsum_valid,
    output logic               o_bsum_ready,
    input  logic [  SUM_W-1:0] i_bsum,

    // block scheduler
    output logic  o_desc_valid,
    input  logic  i_desc_ready,
    output desc_t o_desc,

    // pipeline progress
    input logic             i_scene_cut_valid,
    input logic [CTX_W-1:0] i_scene_cut_ctx,
    input logic             i_scene_cut,
    input logic             i_frame_filtered,
    input logic [CTX_W-1:0] i_frame_filtered_ctx,
    input logic             i_frame_emitted,
    input logic [CTX_W-1:0] i_frame_emitted_ctx,

    // DMA
    input logic                     i_rd_issue,
    input logic        [SLOT_W-1:0] i_rd_issue_slot,
    input logic                     i_rd_done,
    input logic        [SLOT_W-1:0] i_rd_done_slot,
    input logic                     i_rd_err_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // A read error names its frame itself, so its context tag is not used.
    input dma_rd_err_t              i_rd_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     i_wr_ack_valid,
    input dma_wr_ack_t              i_wr_ack,

    // shared state
    output ctx_t         [  NUM_CTX-1:0] o_ctx_table,
    output slot_commit_t [NUM_SLOTS-1:0] o_slot_commit,

    // slot allocated for writing, its cached tiles are stale
    output logic              o_slot_alloc_valid,
    output logic [SLOT_W-1:0] o_slot_alloc
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned LIST_LEN_W = $clog2(NUM_REFS + 1);
  localparam int unsigned SLOT_CODES = 1 << SLOT_W;

  // frames older than the cut frame leave the list, which keeps t-1 and t-2
  localparam logic [FRAME_W-1:0] CUT_KEEP_AGE = FRAME_W'(2);

  // steering index plus a frame distance, modulo K, by compares alone
  localparam int unsigned STEER_SUM_W = STEER_W + 1;

  function automatic logic [STEER_W-1:0] next_steer(input logic [STEER_W-1:0] steer,
                                                    input logic [STEER_W-1:0] distance,
                                                    input logic [ANGLES_W-1:0] angles);
    logic [STEER_SUM_W-1:0] sum;
    sum = STEER_SUM_W'(steer) + STEER_SUM_W'(distance);
    for (int i = 0; i < (1 << STEER_W); i++) begin
      if ((angles != '0) && (sum >= STEER_SUM_W'(angles))) begin
        sum = sum - STEER_SUM_W'(angles);
      end
    end
    return STEER_W'(sum);
  endfunction

  typedef enum logic [2:0] {
    S_IDLE,    // wait for a start of frame
    S_SAMPLE,  // sample the live set
    S_CHECK,   // commit check in flight
    S_FLUSH,   // apply the flush causes
    S_CUT,     // wait for the scene-cut decision of frame n-2
    S_ALLOC    // wait for tag, slot and drain, then grant
  } seq_state_e;

  // ===========================================================================
  // Signals
  // ===========================================================================

  // admission
  seq_state_e                                 state_r;
  seq_state_e                                 state_nxt;
  logic                                       active_r;
  cfg_t                                       committed_cfg_r;
  geom_t                                      committed_geom_r;
  logic                                       commit_apply;
  logic                                       commit_refuse;
  logic                                       check_done;
  logic                                       check_pass;
  cfg_t                                       check_cfg;
  geom_t                                      check_geom;

  // flush causes
  logic                                       has_prev_r;
  logic       [     DIM_W-1:0]                prev_width_r;
  logic       [     DIM_W-1:0]                prev_height_r;
  depth_e                                     prev_depth_r;
  logic                                       prev_block16_r;
  logic       [ NUM_SLOTS-1:0][   PAGE_W-1:0] prev_base_r;
  logic       [  ANGLES_W-1:0]                prev_angles_r;
  logic                                       prev_malformed_r;
  logic                                       format_change;
  logic                                       base_change;
  logic                                       flush;
  logic                                       drain_r;
  logic                                       drained;

  // steered-angle sequence
  logic                                       compounding;
  logic       [   STEER_W-1:0]                sof_steer_r;
  logic       [   STEER_W-1:0]                expected_steer_r;
  logic       [  ANGLES_W-1:0]                angles_nxt;
  logic                                       steer_high;
  logic                                       steer_break;
  logic                                       angle_flush;
  logic                                       angle_drop_r;
  logic                                       angle_error_r;
  logic       [   NUM_CTX-1:0]                no_history_r;

  // frame counters
  logic       [   FRAME_W-1:0]                frame_count_r;
  logic       [     CTX_W-1:0]                next_tag;
  logic       [    SLOT_W-1:0]                next_slot_r;
  logic                                       alloc_valid_r;
  logic       [    SLOT_W-1:0]                alloc_slot_r;
  logic       [           1:0]                started_r;
  logic                                       frame_open_r;
  logic                                       grant;
  logic                                       sof_grant_r;
  logic       [     CTX_W-1:0]                sof_ctx_r;

  // history list, newest first
  logic       [  NUM_REFS-1:0][  FRAME_W-1:0] list_frame_r;
  logic       [  NUM_REFS-1:0][   SLOT_W-1:0] list_slot_r;
  logic       [  NUM_REFS-1:0][  STEER_W-1:0] list_steer_r;
  logic       [  NUM_REFS-1:0][  FRAME_W-1:0] list_distance_r;
  logic       [  NUM_REFS-1:0][  FRAME_W-1:0] list_distance_nxt;
  logic       [  NUM_REFS-1:0]                list_near_r;
  logic       [  NUM_REFS-1:0]                list_recent_r;
  logic       [  NUM_REFS-1:0]                list_in_reach;
  logic       [LIST_LEN_W-1:0]                list_len_r;
  logic       [LIST_LEN_W-1:0]                list_len_nxt;
  logic                                       list_push;
  logic       [LIST_LEN_W-1:0]                cut_len;
  logic       [  NUM_REFS-1:0]                cut_keep;

  // scene-cut decisions, one per tag
  logic       [     CTX_W-1:0]                cut_tag;
  logic                                       cut_wait;
  logic                                       cut_apply;
  logic       [   NUM_CTX-1:0]                cut_known_r;
  logic       [   NUM_CTX-1:0]                cut_r;

  // contexts
  logic       [   NUM_CTX-1:0]                ctx_valid_r;
  ctx_t       [   NUM_CTX-1:0]                ctx_entry_r;
  ctx_t       [   NUM_CTX-1:0]                ctx_table;
  ctx_t                                       new_ctx;
  logic       [   NUM_CTX-1:0]                emitted_r;
  logic       [   NUM_CTX-1:0]                refs_held_r;
  logic       [   NUM_CTX-1:0][NUM_SLOTS-1:0] ref_mask_r;
  logic       [ NUM_SLOTS-1:0]                new_ref_mask;
  logic       [   NUM_CTX-1:0]                ctx_release;
  logic       [   NUM_CTX-1:0]                ctx_busy;
  logic       [ NUM_SLOTS-1:0]                ref_held;
  logic       [           2:0]                num_refs;

  // slots, padded to every slot code so that any index reads a defined bit
  logic       [ NUM_SLOTS-1:0]                slot_free;
  logic       [ NUM_SLOTS-1:0]                slot_writing;
  logic       [SLOT_CODES-1:0]                slot_free_code;
  logic       [SLOT_CODES-1:0]                slot_writing_code;
  logic                                       reads_idle;
  logic                                       write_err;

  // events
  logic       [NUM_EVENTS-1:0]                events_r;
  logic       [NUM_EVENTS-1:0]                events_nxt;
  err_info_t                                  read_err_info_r;

  // ===========================================================================
  // Commit check
  // ===========================================================================

  vtnr_seq_check u_check (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(state_r == S_SAMPLE),
      .i_cfg  (i_cfg),
      .o_done (check_done),
      .o_pass (check_pass),
      .o_cfg  (check_cfg),
      .o_geom (check_geom)
  );

  assign commit_apply  = (state_r == S_CHECK) && check_done && check_pass;
  assign commit_refuse = (state_r == S_CHECK) && check_done && !check_pass;

  always_ff @(posedge i_clk) begin
    if (commit_apply) begin
      committed_cfg_r  <= check_cfg;
      committed_geom_r <= check_geom;
    end
  end

  // ===========================================================================
  // Flush causes
  // ===========================================================================

  assign format_change = has_prev_r && ((committed_cfg_r.width != prev_width_r)
    || (committed_cfg_r.height != prev_height_r) || (committed_cfg_r.depth != prev_depth_r)
    || (committed_cfg_r.block16 != prev_block16_r) || (committed_cfg_r.angles != prev_angles_r));
  assign base_change = has_prev_r && (committed_cfg_r.slot_base != prev_base_r);

  // Extra lines arrive before the next TUSER beat, but the pulse is taken
  // here as well in case it lands in the flush cycle itself.
  assign flush = i_flush_pending || prev_malformed_r || i_extra_lines || format_change
    || base_change;

  // a new base waits until nothing of the old bases is in flight
  assign drained = !(|ctx_busy) && reads_idle;

  // ===========================================================================
  // Steered-angle sequence
  // ===========================================================================

  assign compounding = (committed_cfg_r.angles > ANGLES_W'(1));

  // The newest list frame is always the previous frame here, because every
  // cause that leaves a frame out of the list also empties it, so its
  // distance fits the three bits that the expected index is formed from.
  // The index is registered one cycle ahead of its use in S_FLUSH. The list
  // cannot change in the cycle before, and K is taken as the commit leaves it.
  assign angles_nxt = commit_apply ? check_cfg.angles : committed_cfg_r.angles;

  always_ff @(posedge i_clk) begin
    expected_steer_r <= next_steer(list_steer_r[0], STEER_W'(list_distance_r[0]), angles_nxt);
  end

  assign steer_high = compounding && (sof_steer_r >= STEER_W'(committed_cfg_r.angles));
  assign steer_break = compounding && !flush && (list_len_r != '0)
    && (sof_steer_r != expected_steer_r);
  assign angle_flush = steer_high || steer_break;

  // The index is taken once the admission has started. The input stage holds
  // the start-of-frame beat, and with it the index, until the grant.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sof_steer_r   <= '0;
      angle_drop_r  <= 1'b0;
      angle_error_r <= 1'b0;
    end else begin
      if ((state_r == S_IDLE) && (state_nxt != S_IDLE)) begin
        sof_steer_r <= i_sof_steer;
      end
      if (state_r == S_FLUSH) begin
        angle_drop_r  <= steer_high;
        angle_error_r <= angle_flush;
      end
    end
  end

  // ===========================================================================
  // Scene cut
  // ===========================================================================

  // Frame n-2 holds tag n-2 mod 4 until frame n+2 is granted, so its decision
  // is still in the table at frame n's start of frame.
  assign cut_tag   = next_tag - CTX_W'(2);
  assign cut_wait  = (started_r == 2'd2) && !cut_known_r[cut_tag];
  assign cut_apply = (started_r == 2'd2) && cut_r[cut_tag];

  always_comb begin
    for (int k = 0; k < NUM_REFS; k++) begin
      cut_keep[k] = (LIST_LEN_W'(k) < list_len_r) && list_recent_r[k];
    end
    cut_len = '0;
    for (int k = 0; k < NUM_REFS; k++) begin
      cut_len = cut_len + LIST_LEN_W'(cut_keep[k]);
    end
  end

  // ===========================================================================
  // Admission state machine
  // ===========================================================================

  assign next_tag = frame_count_r[CTX_W-1:0];

  always_comb begin
    state_nxt = state_r;
    grant     = 1'b0;

    case (state_r)
      S_IDLE: begin
        if (i_sof_req && i_enable && !frame_open_r) begin
          if (i_commit_pending) begin
            state_nxt = S_SAMPLE;
          end else if (active_r) begin
            state_nxt = S_FLUSH;
          end
        end
      end

      S_SAMPLE: state_nxt = S_CHECK;

      S_CHECK: begin
        if (check_done) begin
          state_nxt = (check_pass || active_r) ? S_FLUSH : S_IDLE;
        end
      end

      S_FLUSH: state_nxt = S_CUT;

      S_CUT: begin
        if (!cut_wait) begin
          state_nxt = S_ALLOC;
        end
      end

      S_ALLOC: begin
        if (!ctx_busy[next_tag] && slot_free_code[next_slot_r] && (!drain_r || drained)) begin
          grant     = 1'b1;
          state_nxt = S_IDLE;
        end
      end

      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= S_IDLE;
      active_r <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      active_r <= active_r || commit_apply;
    end
  end

  assign o_commit_taken   = (state_r == S_SAMPLE);
  assign o_commit_refused = commit_refuse;
  assign o_flush_taken    = (state_r == S_FLUSH) && i_flush_pending;

  // ===========================================================================
  // Frame counters and grant
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_count_r <= '0;
      next_slot_r   <= '0;
      started_r     <= '0;
      frame_open_r  <= 1'b0;
      sof_grant_r   <= 1'b0;
      sof_ctx_r     <= '0;
      alloc_valid_r <= 1'b0;
      alloc_slot_r  <= '0;
    end else begin
      sof_grant_r   <= grant;
      alloc_valid_r <= grant;
      if (grant) begin
        alloc_slot_r  <= next_slot_r;
        frame_count_r <= frame_count_r + 1'b1;
        next_slot_r   <= (next_slot_r == SLOT_W'(NUM_SLOTS - 1)) ? '0 : next_slot_r + 1'b1;
        started_r     <= (started_r == 2'd2) ? started_r : started_r + 1'b1;
        sof_ctx_r     <= next_tag;
      end
      if (grant) begin
        frame_open_r <= 1'b1;
      end else if (i_frame_end) begin
        frame_open_r <= 1'b0;
      end
    end
  end

  assign o_sof_grant        = sof_grant_r;
  assign o_slot_alloc_valid = alloc_valid_r;
  assign o_slot_alloc       = alloc_slot_r;
  assign o_sof_ctx          = sof_ctx_r;
  assign o_frame_count      = frame_count_r;
  assign o_active           = active_r;

  // ===========================================================================
  // Previous frame
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_prev_r       <= 1'b0;
      prev_malformed_r <= 1'b0;
      drain_r          <= 1'b0;
    end else begin
      if (grant) begin
        has_prev_r <= 1'b1;
      end

      if (state_r == S_FLUSH) begin
        prev_malformed_r <= 1'b0;
      end else if ((i_frame_end && i_frame_malformed) || i_extra_lines) begin
        prev_malformed_r <= 1'b1;
      end

      if (state_r == S_FLUSH) begin
        drain_r <= base_change;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant) begin
      prev_width_r   <= committed_cfg_r.width;
      prev_height_r  <= committed_cfg_r.height;
      prev_depth_r   <= committed_cfg_r.depth;
      prev_block16_r <= committed_cfg_r.block16;
      prev_base_r    <= committed_cfg_r.slot_base;
      prev_angles_r  <= committed_cfg_r.angles;
    end
  end

  // ===========================================================================
  // History list
  // ===========================================================================

  assign list_push = i_frame_end && !i_frame_malformed && !no_history_r[i_frame_end_ctx];

  always_comb begin
    list_len_nxt = list_len_r;
    if (list_push) begin
      list_len_nxt = (list_len_r == LIST_LEN_W'(NUM_REFS)) ? list_len_r : list_len_r + 1'b1;
    end else if ((state_r == S_FLUSH) && (flush || angle_flush)) begin
      list_len_nxt = '0;
    end else if ((state_r == S_CUT) && !cut_wait && cut_apply) begin
      list_len_nxt = cut_len;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_len_r <= '0;
    end else begin
      list_len_r <= list_len_nxt;
    end
  end

  // Frame distances follow the list and the frame count, so they always
  // equal frame_count_r - list_frame_r[k] and no subtraction is timed at the
  // grant. A push needs an open frame and a grant a closed one, so the two
  // never meet. The terms taken from the distances are registered a cycle
  // ahead of their use in S_CUT and S_ALLOC, where neither the list nor K can
  // have just changed.
  always_comb begin
    list_distance_nxt = list_distance_r;
    if (list_push) begin
      list_distance_nxt[0] = frame_count_r - ctx_table[i_frame_end_ctx].frame;
      for (int k = 1; k < NUM_REFS; k++) begin
        list_distance_nxt[k] = list_distance_r[k-1];
      end
    end else if (grant) begin
      for (int k = 0; k < NUM_REFS; k++) begin
        list_distance_nxt[k] = list_distance_r[k] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    list_distance_r <= list_distance_nxt;
    for (int k = 0; k < NUM_REFS; k++) begin
      list_near_r[k]   <= list_distance_r[k] < FRAME_W'(committed_cfg_r.angles);
      list_recent_r[k] <= list_distance_r[k] <= CUT_KEEP_AGE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (list_push) begin
      list_frame_r[0] <= ctx_table[i_frame_end_ctx].frame;
      list_slot_r[0]  <= ctx_table[i_frame_end_ctx].slot;
      list_steer_r[0] <= ctx_table[i_frame_end_ctx].steer;
      for (int k = 1; k < NUM_REFS; k++) begin
        list_frame_r[k] <= list_frame_r[k-1];
        list_slot_r[k]  <= list_slot_r[k-1];
        list_steer_r[k] <= list_steer_r[k-1];
      end
    end
  end

  // ===========================================================================
  // Context table
  // ===========================================================================

  // References are the list frames within K - 1 frames when compounding, and
  // otherwise the newest HISTORY - 1.
  always_comb begin
    for (int k = 0; k < NUM_REFS; k++) begin
      list_in_reach[k] = (LIST_LEN_W'(k) < list_len_r) && list_near_r[k];
    end
    if (compounding) begin
      num_refs = '0;
      for (int k = 0; k < NUM_REFS; k++) begin
        num_refs = num_refs + 3'(list_in_reach[k]);
      end
    end else if (list_len_r < (committed_cfg_r.hist_depth - 3'd1)) begin
      num_refs = 3'(list_len_r);
    end else begin
      num_refs = committed_cfg_r.hist_depth - 3'd1;
    end
  end

  always_comb begin
    new_ctx          = '0;
    new_ctx.valid    = 1'b1;
    new_ctx.frame    = frame_count_r;
    new_ctx.steer    = sof_steer_r;
    new_ctx.cfg      = committed_cfg_r;
    new_ctx.geom     = committed_geom_r;
    new_ctx.slot     = next_slot_r;
    new_ctx.num_refs = num_refs;
    new_ref_mask     = '0;
    for (int k = 0; k < NUM_REFS; k++) begin
      if (3'(k) < num_refs) begin
        new_ctx.ref_avail[k]         = 1'b1;
        new_ctx.ref_slot[k]          = list_slot_r[k];
        new_ref_mask[list_slot_r[k]] = 1'b1;
      end
    end
  end

  // An entry is released once its frame has been sent, its last block has
  // been filtered and every write to its slot has been answered.
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    assign ctx_busy[c] = ctx_valid_r[c];
    assign ctx_release[c] = ctx_valid_r[c] && emitted_r[c] && !refs_held_r[c]
      && !slot_writing_code[ctx_entry_r[c].slot];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ctx_valid_r[c]  <= 1'b0;
        emitted_r[c]    <= 1'b0;
        refs_held_r[c]  <= 1'b0;
        cut_known_r[c]  <= 1'b0;
        cut_r[c]        <= 1'b0;
        no_history_r[c] <= 1'b0;
      end else if (grant && (next_tag == CTX_W'(c))) begin
        no_history_r[c] <= angle_drop_r;
        ctx_valid_r[c]  <= 1'b1;
        emitted_r[c]    <= 1'b0;
        refs_held_r[c]  <= 1'b1;
        cut_known_r[c]  <= 1'b0;
        cut_r[c]        <= 1'b0;
      end else begin
        if (ctx_release[c]) begin
          ctx_valid_r[c] <= 1'b0;
        end
        if (i_frame_emitted && (i_frame_emitted_ctx == CTX_W'(c))) begin
          emitted_r[c] <= 1'b1;
        end
        if (i_frame_filtered && (i_frame_filtered_ctx == CTX_W'(c))) begin
          refs_held_r[c] <= 1'b0;
        end
        if (i_scene_cut_valid && (i_scene_cut_ctx == CTX_W'(c))) begin
          cut_known_r[c] <= 1'b1;
          cut_r[c]       <= i_scene_cut;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (grant && (next_tag == CTX_W'(c))) begin
        ctx_entry_r[c] <= new_ctx;
        ref_mask_r[c]  <= new_ref_mask;
      end
    end

    always_comb begin
      ctx_table[c]       = ctx_entry_r[c];
      ctx_table[c].valid = ctx_valid_r[c];
    end
  end

  always_comb begin
    ref_held = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (refs_held_r[c]) begin
        ref_held = ref_held | ref_mask_r[c];
      end
    end
  end

  assign o_ctx_table = ctx_table;

  // ===========================================================================
  // Slot ring
  // ===========================================================================

  vtnr_seq_slots u_slots (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc         (grant),
      .i_alloc_slot    (next_slot_r),
      .i_alloc_frame   (frame_count_r),
      .i_alloc_rows    (committed_geom_r.blocks_y),
      .i_ref_held      (ref_held),
      .i_rd_issue      (i_rd_issue),
      .i_rd_issue_slot (i_rd_issue_slot),
      .i_rd_done       (i_rd_done),
      .i_rd_done_slot  (i_rd_done_slot),
      .i_wr_ack_valid  (i_wr_ack_valid),
      .i_wr_ack        (i_wr_ack),
      .o_slot_free     (slot_free),
      .o_writing       (slot_writing),
      .o_reads_idle    (reads_idle),
      .o_slot_commit   (o_slot_commit),
      .o_write_err     (write_err),
      .o_write_err_info(o_write_err_info)
  );

  assign slot_free_code    = SLOT_CODES'(slot_free);
  assign slot_writing_code = SLOT_CODES'(slot_writing);

  // ===========================================================================
  // Block scheduler
  // ===========================================================================

  vtnr_seq_sched u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx_table (ctx_table),
      .i_row_done  (i_row_done),
      .i_row       (i_row),
      .i_bsum_valid(i_bsum_valid),
      .o_bsum_ready(o_bsum_ready),
      .i_bsum      (i_bsum),
      .o_desc_valid(o_desc_valid),
      .i_desc_ready(i_desc_ready),
      .o_desc      (o_desc)
  );

  // ===========================================================================
  // Events and read errors
  // ===========================================================================

  always_comb begin
    events_nxt                 = '0;
    events_nxt[EV_FRAME_DONE]  = i_frame_emitted;
    events_nxt[EV_SCENE_CUT]   = i_scene_cut_valid && i_scene_cut;
    events_nxt[EV_LENGTH_ERR]  = (i_frame_end && i_frame_malformed) || i_extra_lines;
    events_nxt[EV_READ_ERR]    = i_rd_err_valid;
    events_nxt[EV_WRITE_ERR]   = write_err;
    events_nxt[EV_CONFIG_ERR]  = commit_refuse;
    events_nxt[EV_STATS_READY] = 1'b0;
    events_nxt[EV_ANGLE_ERR]   = grant && angle_error_r;
  end

  // The record is taken from the burst's own report, never from the context
  // table, because the error can arrive after the frame's context has been
  // released. The decimated and field bands are charged to reference index 0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r        <= '0;
      read_err_info_r <= '0;
    end else begin
      events_r <= events_nxt;
      if (i_rd_err_valid) begin
        read_err_info_r.frame <= i_rd_err.frame;
        read_err_info_r.ref_index <= (i_rd_err.requester < 3'(NUM_REFS))
          ? REF_W'(i_rd_err.requester) : '0;
        read_err_info_r.slot <= i_rd_err.slot;
        read_err_info_r.resp <= i_rd_err.resp;
      end
    end
  end

  assign o_events        = events_r;
  assign o_read_err_info = read_err_info_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  typedef struct packed {
    logic [DIM_W-1:0] width;
    logic [DIM_W-1:0] height;
    depth_e           depth;
    logic             block16;
  } frame_shape_t;

  frame_shape_t [NUM_SLOTS-1:0] slot_shape_q;

  function automatic frame_shape_t shape_of(input logic [DIM_W-1:0] width,
                                            input logic [DIM_W-1:0] height, input depth_e depth,
                                            input logic block16);
    return '{width: width, height: height, depth: depth, block16: block16};
  endfunction

  always_ff @(posedge i_clk) begin
    if (grant) begin
      slot_shape_q[next_slot_r] <= shape_of(
          committed_cfg_r.width,
          committed_cfg_r.height,
          committed_cfg_r.depth,
          committed_cfg_r.block16
      );
    end
  end

  a_sof_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != S_IDLE |-> i_sof_req);
  a_grant_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> active_r && !frame_open_r);
  a_grant_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> !ctx_table[next_tag].valid);
  a_grant_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant |-> slot_free[next_slot_r] && next_slot_r < SLOT_W'(NUM_SLOTS));
  a_grant_ctx_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sof_grant |-> ctx_table[o_sof_ctx].valid);
  a_frame_end_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_end |-> frame_open_r && ctx_table[i_frame_end_ctx].valid);
  a_admit_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != S_IDLE |-> !frame_open_r);
  a_list_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_len_r <= LIST_LEN_W'(NUM_REFS));
  a_refs_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> num_refs <= 3'(list_len_r));

  // precomputed list terms against the expressions they replace
  for (genvar k = 0; k < NUM_REFS; k++) begin : g_list_assert
    a_list_distance :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      LIST_LEN_W'(k) < list_len_r |-> list_distance_r[k] == frame_count_r - list_frame_r[k]);
    a_list_near :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant && (LIST_LEN_W'(k) < list_len_r) |->
        list_near_r[k] == ((frame_count_r - list_frame_r[k]) < FRAME_W'(committed_cfg_r.angles)));
    a_list_recent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == S_CUT) && (LIST_LEN_W'(k) < list_len_r) |->
        list_recent_r[k] == ((frame_count_r - list_frame_r[k]) <= CUT_KEEP_AGE));
  end
  a_expected_steer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_FLUSH) && (list_len_r != '0) |-> expected_steer_r == next_steer(
      list_steer_r[0], STEER_W'(frame_count_r - list_frame_r[0]), committed_cfg_r.angles
  ));

  // without compounding, the references of release 1.1
  a_single_angle_refs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant && !compounding |-> num_refs == ((3'(list_len_r) < committed_cfg_r.hist_depth - 3'd1)
      ? 3'(list_len_r) : committed_cfg_r.hist_depth - 3'd1));
  a_single_angle_no_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    events_nxt[EV_ANGLE_ERR] |-> compounding && grant);
  a_single_angle_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant && !compounding |-> !angle_drop_r);

  // the index is held at the port from the start of admission to the grant
  a_sof_steer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != S_IDLE |-> i_sof_steer == sof_steer_r);

  // references within K - 1 frames, one per steering index, in sequence
  a_refs_in_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant && compounding |-> num_refs < 3'(committed_cfg_r.angles)
      && ((list_in_reach & ~((NUM_REFS'(1) << num_refs) - 1'b1)) == '0));
  a_dropped_no_refs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant && angle_drop_r |-> num_refs == '0 && sof_steer_r >= STEER_W'(committed_cfg_r.angles));

  for (genvar j = 0; j < NUM_REFS; j++) begin : g_steer_assert
    a_sequence_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant && compounding && (3'(j) < num_refs) |->
        (32'(list_steer_r[j]) + 32'(frame_count_r - list_frame_r[j])) % 32'(committed_cfg_r.angles)
          == 32'(sof_steer_r));
    for (genvar k = j + 1; k < NUM_REFS; k++) begin : g_pair
      a_refs_steer_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grant && compounding && (3'(k) < num_refs) |-> list_steer_r[j] != list_steer_r[k]);
    end
  end
  a_emitted_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_emitted |-> ctx_table[i_frame_emitted_ctx].valid);
  a_filtered_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_filtered |-> ctx_table[i_frame_filtered_ctx].valid);
  a_cut_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_scene_cut_valid |-> ctx_table[i_scene_cut_ctx].valid);
  a_wr_ack_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_ack_valid |-> ctx_table[i_wr_ack.ctx].valid && ctx_table[i_wr_ack.ctx].slot == i_wr_ack.slot);

  // frame events against the open frame
  a_frame_end_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_end |-> !sof_grant_r && (i_frame_end_ctx == sof_ctx_r));
  a_filtered_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_filtered |-> !(frame_open_r && (i_frame_filtered_ctx == sof_ctx_r)));
  a_emitted_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_emitted |-> !(frame_open_r && (i_frame_emitted_ctx == sof_ctx_r)));

  // a slot that is referenced cannot be given to a new frame
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_assert
    for (genvar k = 0; k < NUM_REFS; k++) begin : g_ref_assert
      a_ref_shape :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ctx_table[c].valid && refs_held_r[c] && ctx_table[c].ref_avail[k]
          |-> slot_shape_q[ctx_table[c].ref_slot[k]] == shape_of(
          ctx_table[c].cfg.width,
          ctx_table[c].cfg.height,
          ctx_table[c].cfg.depth,
          ctx_table[c].cfg.block16
      ));
      a_ref_not_own :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ctx_table[c].valid && ctx_table[c].ref_avail[k]
          |-> ctx_table[c].ref_slot[k] != ctx_table[c].slot);
    end
  end
`endif

endmodule
