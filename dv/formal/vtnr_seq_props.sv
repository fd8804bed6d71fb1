// =============================================================================
// vtnr_seq_props.sv : reference and allocation properties of the sequencer
// =============================================================================

module vtnr_seq_props
  import vtnr_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input cfg_t                         i_cfg,
    input logic                         i_enable,
    input logic                         i_commit_pending,
    input logic                         i_flush_pending,
    input logic                         i_sof_req,
    input logic        [  STEER_W-1:0]  i_sof_steer,
    input logic                         i_frame_end,
    input logic        [    CTX_W-1:0]  i_frame_end_ctx,
    input logic                         i_frame_malformed,
    input logic                         i_extra_lines,
    input logic                         i_row_done,
    input row_t                         i_row,
    input logic                         i_bsum_valid,
    input logic        [    SUM_W-1:0]  i_bsum,
    input logic                         i_desc_ready,
    input logic                         i_scene_cut_valid,
    input logic        [    CTX_W-1:0]  i_scene_cut_ctx,
    input logic                         i_scene_cut,
    input logic                         i_frame_filtered,
    input logic        [    CTX_W-1:0]  i_frame_filtered_ctx,
    input logic                         i_frame_emitted,
    input logic        [    CTX_W-1:0]  i_frame_emitted_ctx,
    input logic                         i_rd_issue,
    input logic        [   SLOT_W-1:0]  i_rd_issue_slot,
    input logic                         i_rd_done,
    input logic        [   SLOT_W-1:0]  i_rd_done_slot,
    input logic                         i_rd_err_valid,
    input dma_rd_err_t                  i_rd_err,
    input logic                         i_wr_ack_valid,
    input dma_wr_ack_t                  i_wr_ack
);

  logic                                o_commit_taken;
  logic                                o_commit_refused;
  logic                                o_flush_taken;
  logic         [     NUM_EVENTS-1:0]  o_events;
  logic                                o_active;
  logic         [        FRAME_W-1:0]  o_frame_count;
  err_info_t                           o_read_err_info;
  err_info_t                           o_write_err_info;
  logic                                o_sof_grant;
  logic         [          CTX_W-1:0]  o_sof_ctx;
  logic                                o_bsum_ready;
  logic                                o_desc_valid;
  desc_t                               o_desc;
  ctx_t         [        NUM_CTX-1:0]  o_ctx_table;
  slot_commit_t [      NUM_SLOTS-1:0]  o_slot_commit;
  logic                                o_slot_alloc_valid;
  logic         [         SLOT_W-1:0]  o_slot_alloc;

  vtnr_seq u_seq (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (i_cfg),
      .i_enable            (i_enable),
      .i_commit_pending    (i_commit_pending),
      .i_flush_pending     (i_flush_pending),
      .o_commit_taken      (o_commit_taken),
      .o_commit_refused    (o_commit_refused),
      .o_flush_taken       (o_flush_taken),
      .o_events            (o_events),
      .o_active            (o_active),
      .o_frame_count       (o_frame_count),
      .o_read_err_info     (o_read_err_info),
      .o_write_err_info    (o_write_err_info),
      .i_sof_req           (i_sof_req),
      .i_sof_steer         (i_sof_steer),
      .o_sof_grant         (o_sof_grant),
      .o_sof_ctx           (o_sof_ctx),
      .i_frame_end         (i_frame_end),
      .i_frame_end_ctx     (i_frame_end_ctx),
      .i_frame_malformed   (i_frame_malformed),
      .i_extra_lines       (i_extra_lines),
      .i_row_done          (i_row_done),
      .i_row               (i_row),
      .i_bsum_valid        (i_bsum_valid),
      .o_bsum_ready        (o_bsum_ready),
      .i_bsum              (i_bsum),
      .o_desc_valid        (o_desc_valid),
      .i_desc_ready        (i_desc_ready),
      .o_desc              (o_desc),
      .i_scene_cut_valid   (i_scene_cut_valid),
      .i_scene_cut_ctx     (i_scene_cut_ctx),
      .i_scene_cut         (i_scene_cut),
      .i_frame_filtered    (i_frame_filtered),
      .i_frame_filtered_ctx(i_frame_filtered_ctx),
      .i_frame_emitted     (i_frame_emitted),
      .i_frame_emitted_ctx (i_frame_emitted_ctx),
      .i_rd_issue          (i_rd_issue),
      .i_rd_issue_slot     (i_rd_issue_slot),
      .i_rd_done           (i_rd_done),
      .i_rd_done_slot      (i_rd_done_slot),
      .i_rd_err_valid      (i_rd_err_valid),
      .i_rd_err            (i_rd_err),
      .i_wr_ack_valid      (i_wr_ack_valid),
      .i_wr_ack            (i_wr_ack),
      .o_ctx_table         (o_ctx_table),
      .o_slot_commit       (o_slot_commit),
      .o_slot_alloc_valid  (o_slot_alloc_valid),
      .o_slot_alloc        (o_slot_alloc)
  );

  // ===========================================================================
  // Frame held in each slot, and the contexts holding references
  // ===========================================================================

  // A context holds its references from its grant until its frame is
  // filtered. The grant shows at the ports one cycle after the slot ring
  // allocates, so the newest context is counted from that cycle.
  logic [NUM_SLOTS-1:0]              slot_known_r;
  logic [NUM_SLOTS-1:0][FRAME_W-1:0] slot_frame_r;
  logic [  NUM_CTX-1:0]              held_r;
  logic [  NUM_CTX-1:0]              held;
  logic                              open_r;
  logic [    CTX_W-1:0]              open_ctx_r;
  logic [  NUM_CTX-1:0]              ref_frame_ok;
  logic [  NUM_CTX-1:0]              ref_not_own;
  logic                              alloc_unreferenced;
  logic                              alloc_unowned;
  logic                              alloc_free;
  logic                              inputs_legal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_known_r <= '0;
      held_r       <= '0;
      open_r       <= 1'b0;
    end else begin
      held_r <= held;
      if (i_frame_filtered) begin
        held_r[i_frame_filtered_ctx] <= 1'b0;
      end
      if (o_slot_alloc_valid) begin
        slot_known_r[o_slot_alloc] <= 1'b1;
      end
      if (o_sof_grant) begin
        open_r <= 1'b1;
      end else if (i_frame_end) begin
        open_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_slot_alloc_valid) begin
      slot_frame_r[o_slot_alloc] <= o_ctx_table[o_sof_ctx].frame;
    end
    if (o_sof_grant) begin
      open_ctx_r <= o_sof_ctx;
    end
  end

  always_comb begin
    held = held_r;
    if (o_sof_grant) begin
      held[o_sof_ctx] = 1'b1;
    end
  end

  // position k of a context refers to frame t-1-k, held in its slot
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_refs
    always_comb begin
      ref_frame_ok[c] = 1'b1;
      ref_not_own[c]  = 1'b1;
      for (int k = 0; k < NUM_REFS; k++) begin
        if (held[c] && o_ctx_table[c].ref_avail[k]) begin
          if (!slot_known_r[o_ctx_table[c].ref_slot[k]] ||
              slot_frame_r[o_ctx_table[c].ref_slot[k]] !=
              o_ctx_table[c].frame - FRAME_W'(k + 1)) begin
            ref_frame_ok[c] = 1'b0;
          end
          if (o_ctx_table[c].ref_slot[k] == o_ctx_table[c].slot) begin
            ref_not_own[c] = 1'b0;
          end
        end
      end
    end
  end

  // the slot given to the newest frame
  always_comb begin
    alloc_unreferenced = 1'b1;
    alloc_unowned      = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int k = 0; k < NUM_REFS; k++) begin
        if (o_slot_alloc_valid && held[c] && o_ctx_table[c].ref_avail[k] &&
            o_ctx_table[c].ref_slot[k] == o_slot_alloc) begin
          alloc_unreferenced = 1'b0;
        end
      end
      if (o_slot_alloc_valid && CTX_W'(c) != o_sof_ctx && o_ctx_table[c].valid &&
          o_ctx_table[c].slot == o_slot_alloc) begin
        alloc_unowned = 1'b0;
      end
    end
  end

  assign alloc_free = !u_seq.u_slots.i_alloc || u_seq.u_slots.o_slot_free[u_seq.u_slots.i_alloc_slot];

  // a frame is filtered and sent only after its input has ended
  function automatic logic open_named(input logic [CTX_W-1:0] ctx);
    return (open_r && ctx == open_ctx_r) || (o_sof_grant && ctx == o_sof_ctx);
  endfunction

  // contracts of the input stage and the pipeline, as the unit's own
  // assertions state them
  assign inputs_legal =
      (!i_frame_end || (open_r && !o_sof_grant && i_frame_end_ctx == open_ctx_r)) &&
      (!i_frame_filtered || (o_ctx_table[i_frame_filtered_ctx].valid &&
                             !open_named(i_frame_filtered_ctx))) &&
      (!i_frame_emitted || (o_ctx_table[i_frame_emitted_ctx].valid &&
                            !open_named(i_frame_emitted_ctx))) &&
      (!i_scene_cut_valid || o_ctx_table[i_scene_cut_ctx].valid);

  // ===========================================================================
  // Steered-angle sequence
  // ===========================================================================

  // (steer + distance) mod K, by compares, for K from 2 to 5
  function automatic logic [STEER_W-1:0] steer_plus(input logic [STEER_W-1:0] steer,
                                                    input logic [STEER_W-1:0] distance,
                                                    input logic [ANGLES_W-1:0] angles);
    logic [STEER_W:0] sum;
    sum = (STEER_W + 1)'(steer) + (STEER_W + 1)'(distance);
    for (int i = 0; i < 8; i++) begin
      if (angles > ANGLES_W'(1) && sum >= (STEER_W + 1)'(angles)) begin
        sum = sum - (STEER_W + 1)'(angles);
      end
    end
    return STEER_W'(sum);
  endfunction

  logic grant_sequence_ok;
  logic grant_steer_distinct;
  logic grant_single_angle;
  logic angle_event_ok;

  // At a grant with K of 2 or more, reference k was frame t-1-k and its index
  // plus k + 1 is the new frame's index. With K = 1 the references are those
  // of HISTORY alone, and no angle error is raised.
  always_comb begin
    grant_sequence_ok    = 1'b1;
    grant_steer_distinct = 1'b1;
    grant_single_angle   = 1'b1;
    if (u_seq.grant && u_seq.compounding) begin
      grant_sequence_ok = u_seq.num_refs < 3'(u_seq.committed_cfg_r.angles);
      for (int k = 0; k < NUM_REFS; k++) begin
        if (3'(k) < u_seq.num_refs) begin
          if (steer_plus(u_seq.list_steer_r[k], STEER_W'(k + 1), u_seq.committed_cfg_r.angles) !=
              u_seq.sof_steer_r) begin
            grant_sequence_ok = 1'b0;
          end
          for (int j = 0; j < k; j++) begin
            if (u_seq.list_steer_r[j] == u_seq.list_steer_r[k]) begin
              grant_steer_distinct = 1'b0;
            end
          end
        end
      end
    end
    if (u_seq.grant && !u_seq.compounding) begin
      grant_single_angle = !u_seq.angle_drop_r && u_seq.num_refs ==
          ((3'(u_seq.list_len_r) < u_seq.committed_cfg_r.hist_depth - 3'd1) ?
           3'(u_seq.list_len_r) : u_seq.committed_cfg_r.hist_depth - 3'd1);
    end
  end

  assign angle_event_ok = !u_seq.events_nxt[EV_ANGLE_ERR] || u_seq.compounding;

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
      assume (inputs_legal);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      f_ref_frame : assert (&ref_frame_ok);
      f_ref_not_own : assert (&ref_not_own);
      f_alloc_unreferenced : assert (alloc_unreferenced);
      f_alloc_unowned : assert (alloc_unowned);
      f_alloc_free : assert (alloc_free);
      f_sequence : assert (grant_sequence_ok);
      f_steer_distinct : assert (grant_steer_distinct);
      f_single_angle : assert (grant_single_angle);
      f_angle_event : assert (angle_event_ok);
    end
  end

  // A committed set passed the range check, and a change of K is a format
  // change, which the cut leaves free.
  always_comb begin
    if (i_rst_n && u_seq.check_done && u_seq.check_pass) begin
      assume (u_seq.check_cfg.angles != '0 && u_seq.check_cfg.angles <= ANGLES_W'(MAX_ANGLES));
    end
    if (i_rst_n && u_seq.has_prev_r && u_seq.committed_cfg_r.angles != u_seq.prev_angles_r) begin
      assume (u_seq.format_change);
    end
  end

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------

  // Frame f is written to slot f mod 6 counted from reset, so the age of a
  // frame (frames granted since) names its slot back from the next one.
  localparam int unsigned AGE_W = 3;

  logic [AGE_W-1:0] grants_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grants_r <= '0;
    end else if (o_slot_alloc_valid && grants_r != '1) begin
      grants_r <= grants_r + 1'b1;
    end
  end

  function automatic logic [SLOT_W-1:0] slot_back(input logic [SLOT_W-1:0] slot,
                                                 input logic [FRAME_W-1:0] age);
    int unsigned back;
    back = (32'(slot) + 6 * NUM_SLOTS - 32'(age)) % NUM_SLOTS;
    return SLOT_W'(back);
  endfunction

  // admission states before the flush, as the sequencer numbers them
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_FLUSH = 3'd3;

  logic [FRAME_W-1:0] frame_count;
  logic [        2:0] state;

  assign frame_count = u_seq.frame_count_r;
  assign state       = 3'(u_seq.state_r);

  function automatic logic [FRAME_W-1:0] age_of(input logic [FRAME_W-1:0] count,
                                                input logic [FRAME_W-1:0] frame);
    return count - frame;
  endfunction

  logic [NUM_CTX-1:0] h_ctx_ok;
  logic [NUM_CTX-1:0] h_refs_ok;
  logic [NUM_SLOTS-1:0] h_slot_ok;
  logic               h_list_ok;
  logic               h_grant_ok;
  logic [FRAME_W-1:0] granted;

  // grants not yet seen in the model counter count too
  assign granted = FRAME_W'(grants_r) + FRAME_W'(u_seq.alloc_valid_r);

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      h_ctx_ok[c]  = 1'b1;
      h_refs_ok[c] = 1'b1;
      if (u_seq.ctx_valid_r[c]) begin
        h_ctx_ok[c] = age_of(frame_count, u_seq.ctx_entry_r[c].frame) >= FRAME_W'(1) &&
            age_of(frame_count, u_seq.ctx_entry_r[c].frame) <= FRAME_W'(NUM_CTX) &&
            age_of(frame_count, u_seq.ctx_entry_r[c].frame) <= granted &&
            u_seq.ctx_entry_r[c].frame[CTX_W-1:0] == CTX_W'(c) &&
            u_seq.ctx_entry_r[c].slot ==
            slot_back(u_seq.next_slot_r, age_of(frame_count, u_seq.ctx_entry_r[c].frame)) &&
            u_seq.ctx_entry_r[c].num_refs <= 3'(NUM_REFS);
        for (int k = 0; k < NUM_REFS; k++) begin
          if (u_seq.ctx_entry_r[c].ref_avail[k] != (3'(k) < u_seq.ctx_entry_r[c].num_refs)) begin
            h_refs_ok[c] = 1'b0;
          end
          if (u_seq.ctx_entry_r[c].ref_avail[k] && u_seq.ctx_entry_r[c].ref_slot[k] !=
              slot_back(u_seq.ctx_entry_r[c].slot, FRAME_W'(k + 1))) begin
            h_refs_ok[c] = 1'b0;
          end
          if (u_seq.ctx_entry_r[c].ref_avail[k] != u_seq.ref_mask_r[c][u_seq.ctx_entry_r[c].ref_slot[k]] &&
              u_seq.ctx_entry_r[c].ref_avail[k]) begin
            h_refs_ok[c] = 1'b0;
          end
          if (u_seq.refs_held_r[c] && u_seq.ctx_entry_r[c].ref_avail[k] &&
              (age_of(frame_count, u_seq.ctx_entry_r[c].frame) + FRAME_W'(k + 1) > FRAME_W'(NUM_SLOTS) ||
               age_of(frame_count, u_seq.ctx_entry_r[c].frame) + FRAME_W'(k + 1) > granted)) begin
            h_refs_ok[c] = 1'b0;
          end
        end
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (u_seq.ref_mask_r[c][s]) begin
            logic found;
            found = 1'b0;
            for (int k = 0; k < NUM_REFS; k++) begin
              if (u_seq.ctx_entry_r[c].ref_avail[k] && 32'(u_seq.ctx_entry_r[c].ref_slot[k]) == s) begin
                found = 1'b1;
              end
            end
            if (!found) begin
              h_refs_ok[c] = 1'b0;
            end
          end
        end
      end
    end

    // every slot granted within the last six frames holds its frame
    for (int s = 0; s < NUM_SLOTS; s++) begin
      logic [FRAME_W-1:0] age;
      age = FRAME_W'((32'(u_seq.next_slot_r) + NUM_SLOTS - s - 1) % NUM_SLOTS + 1);
      h_slot_ok[s] = 1'b1;
      if (age <= FRAME_W'(grants_r) && !(u_seq.alloc_valid_r && age == FRAME_W'(1))) begin
        h_slot_ok[s] = slot_known_r[s] && slot_frame_r[s] == frame_count - age;
      end
    end

    // the list holds consecutive frames, newest first
    h_list_ok = u_seq.list_len_r <= NUM_REFS;
    if (u_seq.list_len_r != '0) begin
      h_list_ok = h_list_ok &&
          (age_of(frame_count, u_seq.list_frame_r[0]) == FRAME_W'(1) ||
           age_of(frame_count, u_seq.list_frame_r[0]) == FRAME_W'(2)) &&
          (!u_seq.frame_open_r || age_of(frame_count, u_seq.list_frame_r[0]) == FRAME_W'(2)) &&
          (u_seq.frame_open_r || age_of(frame_count, u_seq.list_frame_r[0]) == FRAME_W'(1) ||
           (u_seq.prev_malformed_r && state <= STATE_FLUSH));
    end
    for (int k = 0; k < NUM_REFS; k++) begin
      if (3'(k) < 3'(u_seq.list_len_r)) begin
        h_list_ok = h_list_ok &&
            u_seq.list_frame_r[k] == u_seq.list_frame_r[0] - FRAME_W'(k) &&
            age_of(frame_count, u_seq.list_frame_r[k]) <= granted &&
            u_seq.list_slot_r[k] == slot_back(u_seq.next_slot_r, age_of(frame_count, u_seq.list_frame_r[k]));
      end
    end

    // the grant pipeline
    h_grant_ok = (u_seq.alloc_valid_r == u_seq.sof_grant_r) && (!u_seq.alloc_valid_r || (
        u_seq.alloc_slot_r == slot_back(u_seq.next_slot_r, FRAME_W'(1)) &&
        u_seq.sof_ctx_r == CTX_W'(frame_count - 1'b1) &&
        u_seq.ctx_valid_r[u_seq.sof_ctx_r] && u_seq.frame_open_r &&
        state == STATE_IDLE));
  end

  // Every list frame follows the sequence of the K it was taken with, which
  // is the previous frame's K, and the open frame follows the list.
  logic               h_steer_list_ok;
  logic               h_steer_open_ok;
  logic               h_steer_admit_ok;
  logic [ANGLES_W-1:0] list_angles;
  logic [ STEER_W-1:0] open_steer;

  assign list_angles = u_seq.prev_angles_r;
  assign open_steer  = u_seq.ctx_entry_r[u_seq.sof_ctx_r].steer;

  always_comb begin
    h_steer_list_ok = u_seq.list_len_r == '0 || u_seq.has_prev_r;
    if (u_seq.list_len_r != '0 && list_angles > ANGLES_W'(1)) begin
      for (int k = 0; k < NUM_REFS; k++) begin
        if (3'(k) < 3'(u_seq.list_len_r)) begin
          h_steer_list_ok = h_steer_list_ok && u_seq.list_steer_r[k] < STEER_W'(list_angles) &&
              steer_plus(u_seq.list_steer_r[k], STEER_W'(k), list_angles) == u_seq.list_steer_r[0];
        end
      end
    end

    h_steer_open_ok = 1'b1;
    if (u_seq.frame_open_r) begin
      h_steer_open_ok = u_seq.has_prev_r && u_seq.no_history_r[u_seq.sof_ctx_r] ==
          (list_angles > ANGLES_W'(1) && open_steer >= STEER_W'(list_angles)) &&
          (!u_seq.no_history_r[u_seq.sof_ctx_r] || u_seq.list_len_r == '0);
      if (list_angles > ANGLES_W'(1) && !u_seq.no_history_r[u_seq.sof_ctx_r] &&
          u_seq.list_len_r != '0) begin
        h_steer_open_ok = h_steer_open_ok &&
            open_steer == steer_plus(u_seq.list_steer_r[0], STEER_W'(1), list_angles);
      end
    end

    h_steer_admit_ok = 1'b1;
    if (state > STATE_FLUSH) begin
      h_steer_admit_ok = u_seq.angle_drop_r == u_seq.steer_high &&
          (!u_seq.angle_drop_r || u_seq.list_len_r == '0) &&
          (!u_seq.angle_error_r || (u_seq.compounding && u_seq.list_len_r == '0));
      if (u_seq.list_len_r != '0) begin
        h_steer_admit_ok = h_steer_admit_ok &&
            u_seq.committed_cfg_r.angles == list_angles &&
            (!u_seq.compounding || u_seq.sof_steer_r == u_seq.expected_steer_r);
      end
    end
  end

  // list terms that the sequencer keeps in registers
  logic h_terms_ok;

  always_comb begin
    h_terms_ok = 1'b1;
    for (int k = 0; k < NUM_REFS; k++) begin
      if (3'(k) < 3'(u_seq.list_len_r)) begin
        h_terms_ok = h_terms_ok &&
            u_seq.list_distance_r[k] == age_of(frame_count, u_seq.list_frame_r[k]);
        if (state > STATE_FLUSH) begin
          h_terms_ok = h_terms_ok &&
              u_seq.list_near_r[k] == (age_of(frame_count, u_seq.list_frame_r[k]) <
                                       FRAME_W'(u_seq.committed_cfg_r.angles)) &&
              u_seq.list_recent_r[k] == (age_of(frame_count, u_seq.list_frame_r[k]) <= FRAME_W'(2));
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_terms : assert (h_terms_ok);
      h_steer_list : assert (h_steer_list_ok);
      h_steer_open : assert (h_steer_open_ok);
      h_steer_admit : assert (h_steer_admit_ok);
      h_ctx : assert (&h_ctx_ok);
      h_refs : assert (&h_refs_ok);
      h_slots : assert (&h_slot_ok);
      h_list : assert (h_list_ok);
      h_grant : assert (h_grant_ok);
      h_held : assert (held == u_seq.refs_held_r);
      h_held_valid : assert ((u_seq.refs_held_r & ~u_seq.ctx_valid_r) == '0);
      h_open : assert (open_r == u_seq.frame_open_r || o_sof_grant);
      h_open_ctx : assert (!u_seq.frame_open_r || o_sof_grant || open_ctx_r == u_seq.sof_ctx_r);
      h_open_frame :
      assert (!u_seq.frame_open_r || (u_seq.ctx_valid_r[u_seq.sof_ctx_r] &&
          u_seq.refs_held_r[u_seq.sof_ctx_r] && !u_seq.emitted_r[u_seq.sof_ctx_r] &&
          u_seq.sof_ctx_r == CTX_W'(frame_count - 1'b1) &&
          u_seq.ctx_entry_r[u_seq.sof_ctx_r].frame == frame_count - 1'b1));
      h_next_slot : assert (32'(u_seq.next_slot_r) < NUM_SLOTS);
      h_admit_closed : assert (state == STATE_IDLE || !u_seq.frame_open_r);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      c_alloc_while_held :
      cover (o_slot_alloc_valid && o_sof_ctx == CTX_W'(2) && held[1] && o_ctx_table[1].ref_avail[0]);
      c_angle_break : cover (u_seq.steer_break && state == STATE_FLUSH);
    end
  end
`else

  // ===========================================================================
  // Simulation form
  // ===========================================================================

  int unsigned failures = 0;
  int unsigned reuses = 0;
  int unsigned full_refs = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && o_slot_alloc_valid && slot_known_r[o_slot_alloc]) begin
      reuses <= reuses + 1;
    end
    if (i_rst_n && o_sof_grant && o_ctx_table[o_sof_ctx].ref_avail == '1) begin
      full_refs <= full_refs + 1;
    end
  end

  m_inputs_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inputs_legal)
  else fail("testbench broke an input contract");

  a_ref_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &ref_frame_ok)
  else fail($sformatf("a held reference names a slot without its frame (%b)", ref_frame_ok));

  a_ref_not_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &ref_not_own)
  else fail("a context references its own slot");

  a_alloc_unreferenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_unreferenced)
  else fail($sformatf("slot %0d allocated while referenced", o_slot_alloc));

  a_alloc_unowned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_unowned)
  else fail($sformatf("slot %0d allocated while another context owns it", o_slot_alloc));

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_free)
  else fail("slot ring allocated a slot that is not free");

  a_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_sequence_ok)
  else fail("a reference breaks the steered-angle sequence");

  a_steer_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_steer_distinct)
  else fail("two references of one steering index");

  a_single_angle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_single_angle)
  else fail("references at K = 1 differ from those of HISTORY");

  a_angle_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) angle_event_ok)
  else fail("angle error at K = 1");

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("ERROR seq time %0t: %s", $time, what);
    end
  endfunction
`endif

endmodule
