// =============================================================================
// tb_coverage.svh : cover-point sampling in the testbench top
// =============================================================================

vtnr_coverage                 coverage;

initial coverage = new();

// ===========================================================================
// Frame records
// ===========================================================================

// The model's frame records are taken from the tail of the scoreboard's DRAM
// queue, because its expected queue is emptied as soon as a frame compares.
// A record enters the queue when its frame closes, so the flush causes of a
// frame are read once the frame before it has closed and carries its final
// malformed and extra-line flags.
int unsigned                  cover_frames_seen = 0;
vtnr_model_frame              cover_previous;
bit                           cover_flush_written = 1'b0;
bit                           cover_flush_frame      [int unsigned];
int unsigned                  cover_commits = 0;

// A frame flushed by a change of K counts as that change, not as a break.
function automatic void cover_compound(vtnr_model_frame frame);
  angle_event_e event_kind = ANGLE_IN_STEP;
  if (frame.angle_out) event_kind = ANGLE_INDEX_HIGH;
  else if (frame.angle_err) event_kind = ANGLE_BREAK;
  else if (cover_previous != null && frame.flushed_before &&
           cover_previous.cfg.angles != frame.cfg.angles)
    event_kind = ANGLE_K_CHANGE;
  coverage.sample_compound(frame.cfg.angles, event_kind, frame.mean_count, frame.offsets_below,
                           frame.offsets_above);
endfunction

function automatic void cover_frame(vtnr_model_frame frame);
  coverage.sample_config(frame.cfg);
  coverage.sample_spatial(frame.cfg);

  if (cover_previous != null && cover_previous.frame_num + 1 != frame.frame_num)
    cover_previous = null;

  if (frame.flushed_before && cover_flush_frame.exists(frame.frame_num))
    coverage.sample_flush(FLUSH_COMMAND);
  if (cover_previous != null) begin
    vtnr_model_cfg older = cover_previous.cfg;
    vtnr_model_cfg newer = frame.cfg;
    if (frame.flushed_before && (older.width != newer.width || older.height != newer.height))
      coverage.sample_flush(FLUSH_SIZE);
    if (frame.flushed_before && (older.depth_code != newer.depth_code ||
                                 older.block16 != newer.block16))
      coverage.sample_flush(FLUSH_FORMAT);
    if (frame.flushed_before && (cover_previous.malformed || cover_previous.extra_lines))
      coverage.sample_flush(FLUSH_MALFORMED);
    if (frame.flushed_before && older.slot_base != newer.slot_base)
      coverage.sample_flush(FLUSH_BASE);
    if (cover_previous.scene_cut) coverage.sample_flush(FLUSH_SCENE_CUT);
    coverage.sample_spatial_change(older, newer);
  end
  cover_compound(frame);
  cover_previous = frame;
endfunction

always @(negedge clk) begin
  if (scoreboard != null && model != null) begin
    int unsigned fresh;
    int unsigned first;

    if (scoreboard.frames_expected < cover_frames_seen) begin
      cover_frames_seen = 0;
      cover_previous    = null;
    end
    fresh = scoreboard.frames_expected - cover_frames_seen;
    first = scoreboard.dram_pending.size() > fresh ? scoreboard.dram_pending.size() - fresh : 0;
    for (int unsigned i = first; i < scoreboard.dram_pending.size(); i++)
      cover_frame(scoreboard.dram_pending[i]);
    cover_frames_seen = scoreboard.frames_expected;

    // A FLUSH written in the cycle of a start of frame belongs to the next
    // frame, because the block takes the beat before the write.
    if (cover_flush_written) cover_flush_frame[model.frames_begun()] = 1'b1;
    cover_flush_written = 1'b0;
  end
end

// ===========================================================================
// Register writes
// ===========================================================================

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    cover_commits       = 0;
    cover_flush_written = 1'b0;
    cover_flush_frame.delete();
  end else if (apb_if.psel === 1'b1 && apb_if.penable === 1'b1 && apb_if.pready === 1'b1 &&
               apb_if.pwrite === 1'b1 && {apb_if.paddr[11:2], 2'b00} == REG_CTRL &&
               apb_if.pstrb[0] === 1'b1) begin
    if (apb_if.pwdata[1] === 1'b1) cover_commits++;
    if (apb_if.pwdata[2] === 1'b1) cover_flush_written = 1'b1;
  end
end

// ===========================================================================
// Memory error responses
// ===========================================================================

always @(posedge clk) begin
  if (rst_n === 1'b1 && coverage != null) begin
    if (rvalid === 1'b1 && rready === 1'b1 && rresp[1] === 1'b1)
      coverage.sample_read_error(int'(rid), rresp);
    if (bvalid === 1'b1 && bready === 1'b1 && bresp[1] === 1'b1)
      coverage.sample_write_error(int'(bid), bresp);
  end
end

// ===========================================================================
// Start-of-frame holds
// ===========================================================================

// A TUSER beat held while every begun frame has closed is a start of frame
// waiting on one of the steps of the start-of-frame sequence. Each cause is
// counted once per held beat. A slot can only be busy once six frames have
// begun, so earlier holds with a committed set are not counted.
bit                     [2:0] cover_hold_seen = '0;

always @(posedge clk) begin
  if (rst_n !== 1'b1 || monitor == null) begin
    cover_hold_seen = '0;
  end else if (s_if.tvalid === 1'b1 && s_if.tuser === 1'b1 && s_if.tready !== 1'b1) begin
    if (monitor.frames_begun == scoreboard.frames_expected) begin
      hold_cause_e cause;
      bit          counted;

      counted = 1'b1;
      if (!monitor.enable) cause = HOLD_ENABLE;
      else if (monitor.frames_begun == 0 && (cover_commits == 0 || model.last_commit_refused()))
        cause = HOLD_NO_SET;
      else if (monitor.frames_begun >= NUM_SLOTS) cause = HOLD_SLOT;
      else counted = 1'b0;
      if (counted && !cover_hold_seen[cause]) begin
        coverage.sample_hold(cause);
        cover_hold_seen[cause] = 1'b1;
      end
    end
  end else begin
    cover_hold_seen = '0;
  end
end

// ===========================================================================
// Stream shapes
// ===========================================================================

// The shape of each frame is classified from the accepted beats as the block
// sees them, against the size in the register shadow at its start of frame.
// A line of exactly twice the width ended by TLAST is taken as a missing
// TLAST, because a long line is at most 40 pixels over the width in the
// testbench. Beats between frames count as extra lines after a frame and as
// a mid-frame start before the first frame since reset.
bit                           cover_in_frame = 1'b0;
bit                           cover_any_frame = 1'b0;
bit                           cover_gap_counted = 1'b0;
int unsigned                  cover_x = 0;
int unsigned                  cover_y = 0;
int unsigned                  cover_width = 0;
int unsigned                  cover_height = 0;

always @(posedge clk) begin
  if (rst_n !== 1'b1 || coverage == null || monitor == null) begin
    cover_in_frame    = 1'b0;
    cover_any_frame   = 1'b0;
    cover_gap_counted = 1'b0;
  end else if (s_if.tvalid === 1'b1 && s_if.tready === 1'b1) begin
    bit dropped;

    dropped = cover_in_frame && cover_x >= cover_width;

    // start of frame
    if (s_if.tuser === 1'b1 && !dropped) begin
      if (cover_in_frame)
        coverage.sample_shape(cover_x == 0 ? SHAPE_EARLY_TUSER : SHAPE_EARLY_TUSER_MIDLINE);
      cover_in_frame    = 1'b1;
      cover_any_frame   = 1'b1;
      cover_gap_counted = 1'b0;
      cover_x           = 0;
      cover_y           = 0;
      cover_width       = monitor.size_reg[12:0];
      cover_height      = monitor.size_reg[28:16];
    end

    // pixel or beat between frames
    if (!cover_in_frame) begin
      if (!cover_gap_counted)
        coverage.sample_shape(cover_any_frame ? SHAPE_EXTRA_LINES : SHAPE_MID_START);
      cover_gap_counted = 1'b1;
    end else begin
      cover_x++;
      if (s_if.tlast === 1'b1) begin
        if (cover_x < cover_width) coverage.sample_shape(SHAPE_SHORT_LINE);
        else if (cover_x == 2 * cover_width) coverage.sample_shape(SHAPE_NO_TLAST);
        else if (cover_x > cover_width) coverage.sample_shape(SHAPE_LONG_LINE);
        cover_x = 0;
        cover_y++;
        if (cover_y >= cover_height) cover_in_frame = 1'b0;
      end
    end
  end
end

// ===========================================================================
// Output held
// ===========================================================================

// Counted once per hold, against the frame at the head of the scoreboard,
// which is the frame being sent. While that frame is still being received
// the model has not closed it, and the test's own set stands in for it.
int unsigned                  cover_out_held = 0;

always @(posedge clk) begin
  if (rst_n !== 1'b1 || coverage == null || scoreboard == null) begin
    cover_out_held = 0;
  end else if (m_if.tvalid === 1'b1 && m_if.tready !== 1'b1) begin
    int unsigned width = 0;
    bit          enabled = 1'b0;
    if (scoreboard.expected.size() > 0) begin
      width   = scoreboard.expected[0].cfg.width;
      enabled = scoreboard.expected[0].cfg.sp_enable;
    end else if (cfg != null) begin
      width   = cfg.width;
      enabled = cfg.sp_enable;
    end
    cover_out_held++;
    if (width != 0 && cover_out_held == width + 1) coverage.sample_output_hold(enabled);
  end else begin
    cover_out_held = 0;
  end
end
