// =============================================================================
// tb_seq.sv : frame sequencer testbench
// =============================================================================

module tb_seq;
  import vtnr_pkg::*;

  `include "tb_seq_rules.svh"

  localparam int LAG = 3;  // cycles an output may trail its cause
  localparam int GRANT_SLACK = 16;  // cycles a free start of frame may wait
  localparam int CHECK_LAG = 16;  // cycles from a take to its refusal or ACTIVE
  localparam longint WATCHDOG = 60000;  // cycles without progress
  localparam longint MAX_CYCLES = 2500000;
  localparam int unsigned MAX_ERRORS = 1000;

  // wait reasons of a start of frame
  localparam int WAIT_ENABLE = 0;
  localparam int WAIT_CONFIG = 1;
  localparam int WAIT_SLOT_WRITE = 2;
  localparam int WAIT_SLOT_REF = 3;
  localparam int WAIT_SLOT_READ = 4;
  localparam int WAIT_TAG = 5;
  localparam int WAIT_DECISION = 6;
  localparam int WAIT_DRAIN = 7;
  localparam int NUM_WAITS = 8;

  // flush causes
  localparam int FLUSH_REQUEST = 0;
  localparam int FLUSH_SIZE = 1;
  localparam int FLUSH_BASE = 2;
  localparam int FLUSH_MALFORMED = 3;
  localparam int FLUSH_EXTRA = 4;
  localparam int FLUSH_ANGLES = 5;
  localparam int NUM_FLUSHES = 6;

  // steering index outcomes at K of 2 or more
  localparam int ANGLE_IN_SEQUENCE = 0;
  localparam int ANGLE_FIRST = 1;  // list empty, no check
  localparam int ANGLE_BREAK = 2;
  localparam int ANGLE_RANGE = 3;  // index of K or more
  localparam int NUM_ANGLE_CASES = 4;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  cfg_t                          cfg_live;
  logic                          enable = 1'b0;
  logic                          commit_pending = 1'b0;
  logic                          flush_pending = 1'b0;
  logic                          commit_taken;
  logic                          commit_refused;
  logic                          flush_taken;
  logic         [NUM_EVENTS-1:0] events;
  logic                          active;
  logic         [   FRAME_W-1:0] frame_count;
  err_info_t                     read_err_info;
  err_info_t                     write_err_info;
  logic                          sof_req = 1'b0;
  logic         [   STEER_W-1:0] sof_steer = '0;
  logic                          sof_grant;
  logic         [     CTX_W-1:0] sof_ctx;
  logic                          frame_end = 1'b0;
  logic         [     CTX_W-1:0] frame_end_ctx = '0;
  logic                          frame_malformed = 1'b0;
  logic                          extra_lines = 1'b0;
  logic                          row_done = 1'b0;
  row_t                          row = '0;
  logic                          bsum_valid = 1'b0;
  logic                          bsum_ready;
  logic         [     SUM_W-1:0] bsum = '0;
  logic                          desc_valid;
  logic                          desc_ready = 1'b0;
  desc_t                         desc;
  logic                          scene_cut_valid = 1'b0;
  logic         [     CTX_W-1:0] scene_cut_ctx = '0;
  logic                          scene_cut = 1'b0;
  logic                          frame_filtered = 1'b0;
  logic         [     CTX_W-1:0] frame_filtered_ctx = '0;
  logic                          frame_emitted = 1'b0;
  logic         [     CTX_W-1:0] frame_emitted_ctx = '0;
  logic                          rd_issue = 1'b0;
  logic         [    SLOT_W-1:0] rd_issue_slot = '0;
  logic                          rd_done = 1'b0;
  logic         [    SLOT_W-1:0] rd_done_slot = '0;
  logic                          rd_err_valid = 1'b0;
  dma_rd_err_t                   rd_err = '0;
  logic                          wr_ack_valid = 1'b0;
  dma_wr_ack_t                   wr_ack = '0;
  ctx_t         [   NUM_CTX-1:0] ctx_table;
  slot_commit_t [ NUM_SLOTS-1:0] slot_commit;

  vtnr_seq u_seq (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_cfg               (cfg_live),
      .i_enable            (enable),
      .i_commit_pending    (commit_pending),
      .i_flush_pending     (flush_pending),
      .o_commit_taken      (commit_taken),
      .o_commit_refused    (commit_refused),
      .o_flush_taken       (flush_taken),
      .o_events            (events),
      .o_active            (active),
      .o_frame_count       (frame_count),
      .o_read_err_info     (read_err_info),
      .o_write_err_info    (write_err_info),
      .i_sof_req           (sof_req),
      .i_sof_steer         (sof_steer),
      .o_sof_grant         (sof_grant),
      .o_sof_ctx           (sof_ctx),
      .i_frame_end         (frame_end),
      .i_frame_end_ctx     (frame_end_ctx),
      .i_frame_malformed   (frame_malformed),
      .i_extra_lines       (extra_lines),
      .i_row_done          (row_done),
      .i_row               (row),
      .i_bsum_valid        (bsum_valid),
      .o_bsum_ready        (bsum_ready),
      .i_bsum              (bsum),
      .o_desc_valid        (desc_valid),
      .i_desc_ready        (desc_ready),
      .o_desc              (desc),
      .i_scene_cut_valid   (scene_cut_valid),
      .i_scene_cut_ctx     (scene_cut_ctx),
      .i_scene_cut         (scene_cut),
      .i_frame_filtered    (frame_filtered),
      .i_frame_filtered_ctx(frame_filtered_ctx),
      .i_frame_emitted     (frame_emitted),
      .i_frame_emitted_ctx (frame_emitted_ctx),
      .i_rd_issue          (rd_issue),
      .i_rd_issue_slot     (rd_issue_slot),
      .i_rd_done           (rd_done),
      .i_rd_done_slot      (rd_done_slot),
      .i_rd_err_valid      (rd_err_valid),
      .i_rd_err            (rd_err),
      .i_wr_ack_valid      (wr_ack_valid),
      .i_wr_ack            (wr_ack),
      .o_ctx_table         (ctx_table),
      .o_slot_commit       (slot_commit)
  );

  // ===========================================================================
  // Test controls
  // ===========================================================================

  typedef struct {
    int frames;
    int gap_min;
    int gap_max;
    int row_gap_min;
    int row_gap_max;
    int row_limit;  // rows pulsed and not yet fully scheduled
    int lb_lines;  // line-buffer lines, a row takes B of them
    int desc_ready_pct;
    int desc_stall_pct;
    int desc_stall_min;
    int desc_stall_max;
    int bsum_valid_pct;
    int decision_min;
    int decision_max;
    int filter_min;
    int filter_max;
    int emit_min;
    int emit_max;
    int release_min;
    int release_max;
    int ack_min;
    int ack_max;
    int read_pct;
    int read_limit;  // bursts open at once
    int read_min;
    int read_max;
    int long_read_pct;
    int long_read_len;
    int write_err_pct;
    int read_err_pct;
    int late_err_pct;  // long reads that end in an error
    int commit_pct;
    int bad_commit_pct;
    int size_change_pct;
    int base_change_pct;
    int flush_pct;
    int malformed_pct;
    int extra_pct;
    int cut_pct;
    int churn_pct;
    int reset_pct;  // reset after a random row of a frame
    int reset_any_pct;  // reset at a random time from the start of a frame's plan
  } knobs_t;

  typedef struct {
    bit write_cfg;
    cfg_t cfg;
    bit commit;
    bit flush;
    bit malformed;
    bit extra_lines;
    bit cut;
    int gap;
    int decision_hold;
    int filter_hold;
    int emit_hold;
    int write_err_row;  // -1 none, -2 a random row
    int write_err_requester;
    int long_reads;
    int enable_low;  // cycles ENABLE stays low once the request is up
    bit churn;  // live-set write every cycle while the request waits
    int reset_row;  // -1 none, -2 a random row
    int late;  // cycles into the request before its commit and flush are written
    int steer;  // steering index on the start of frame
  } plan_t;

  string       test_name;
  int unsigned seed;
  int unsigned errors = 0;
  longint      cycle = 0;
  longint      last_progress = 0;
  bit          verbose = 1'b0;
  knobs_t      knobs;
  plan_t       plans                                                        [          $];
  cfg_t        good_cfg;  // last set written that passes the check

  // goals of directed tests, checked at the end
  int          need_wait                                                    [  NUM_WAITS];
  int          need_flush                                                   [NUM_FLUSHES];
  int          need_refs                                                    [ NUM_REFS+1];
  int          need_read_errors = 0;
  int          need_late_errors = 0;
  int          need_write_errors = 0;
  int          need_cut_drops = 0;
  int          need_refused = 0;
  int          need_resets = 0;
  int          need_open_rows = 0;
  int          need_open_reads = 0;
  int          need_requester_errors = 0;  // read errors of every requester
  int          need_frames = 1;
  int          need_angle[NUM_ANGLE_CASES];
  int          need_angles_k[MAX_ANGLES+1];  // frames granted at each K
  int          need_failed_refs = 0;  // frames at K >= 2 referencing a failed slot

  // ===========================================================================
  // Reference state
  // ===========================================================================

  typedef struct {
    int      ctx;
    int      slot;
    cfg_t    cfg;
    layout_t layout;
    int      num_refs;
    int      refs[NUM_REFS];  // frame numbers, newest first; by distance at K of 2 or more
    int      steer;
    bit      no_history;  // index of K or more
    bit      ended;
    bit      malformed;
    bit      decided;
    bit      cut;
    bit      filtered;
    bit      emitted;
    bit      writes_done;
    longint  grant_cycle;
    bit      ctx_reported;
  } frame_rec_t;

  typedef struct {
    int           frame_count;
    slot_commit_t commit[NUM_SLOTS];
  } snap_t;

  frame_rec_t frames[$];  // every frame since reset, by number
  int history[$];  // newest first
  int slot_writer[NUM_SLOTS];
  int rows_acked[NUM_SLOTS][NUM_WR];
  bit slot_failed[NUM_SLOTS];
  int slot_fail_row[NUM_SLOTS];
  int reads_open[NUM_SLOTS];
  int tag_frame[NUM_CTX];
  bit have_committed;
  cfg_t committed;
  bit model_active;
  bit prev_malformed;
  bit prev_extra;
  longint active_cycle;
  longint verdicts[$];  // takes of failing sets awaiting their refusal
  string verdict_text[$];

  // start of frame in progress
  bit req_open;
  longint req_start;
  bit req_enable_seen;
  bit req_commit_due;
  bit req_flush_due;
  bit req_commit_taken;
  bit req_flush_taken;
  int req_wait_mask;
  int eligible_run;
  bit req_late_reported;

  // outputs that may trail their cause
  longint cause_cycles[NUM_EVENTS][$];
  longint angle_from[$];  // earliest cycle of each ANGLE_ERR cause
  longint pulse_cycles[NUM_EVENTS][$];
  bit event_driven[NUM_EVENTS];
  err_info_t rd_record_exp;
  longint rd_record_cycle;
  bit wr_record_any;
  err_info_t wr_record_exp;
  longint wr_record_cycle;
  snap_t snaps[$];

  // scheduler
  desc_t exp_descs[$];
  logic [SUM_W-1:0] bsums_taken[$];
  bit desc_held;
  desc_t desc_held_value;
  int rst_low_cycles = 0;

  // monitor to driver
  bit grant_seen = 1'b0;
  int grant_frame = 0;
  bit commit_clear = 1'b0;
  bit flush_clear = 1'b0;
  bit refused_seen = 1'b0;
  bit bsum_xfer = 1'b0;
  int descs_taken_new = 0;

  // coverage
  int cover_wait[NUM_WAITS];
  int cover_flush[NUM_FLUSHES];
  int cover_refs[NUM_REFS+1];
  int commits_ok = 0;
  int commits_refused = 0;
  int cut_drops = 0;
  int read_errors = 0;
  int late_errors = 0;
  int write_errors = 0;
  int grants = 0;
  int resets = 0;
  int max_open_rows = 0;
  int max_open_reads = 0;
  int descs_checked = 0;
  int requester_errors[NUM_RD];
  int cover_angle[NUM_ANGLE_CASES];
  int cover_angles_k[MAX_ANGLES+1];
  int cover_gaps = 0;
  int failed_refs = 0;

  class seq_angle_coverage;
    int angles;
    int outcome;
    int refs;
    bit gap;

    covergroup cg_seq_angles;
      cp_angles: coverpoint angles {bins k[] = {[1 : 5]};}
      cp_outcome: coverpoint outcome {
        bins in_sequence = {0}; bins first = {1}; bins sequence_break = {2}; bins out_of_range = {3};
      }
      cp_refs: coverpoint refs {bins r[] = {[0 : 4]};}
      x_angles_outcome: cross cp_angles, cp_outcome;
      x_angles_refs: cross cp_angles, cp_refs;
    endgroup

    function new();
      cg_seq_angles = new();
    endfunction

    function void sample_grant(int angles, int outcome, int refs, bit gap);
      this.angles  = angles;
      this.outcome = outcome;
      this.refs    = refs;
      this.gap     = gap;
      cg_seq_angles.sample();
    endfunction
  endclass

  seq_angle_coverage angle_cov = new();
  int                last_outcome;  // of the frame last granted at K >= 2
  bit                last_gap;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic void fail(string what);
    errors++;
    if (errors <= 30)
      $display(
          "ERROR test %s seed %0d cycle %0d frame %0d: %s",
          test_name,
          seed,
          cycle,
          frames.size(),
          what
      );
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED %0d errors, stopped at cycle %0d", errors, cycle);
      $fatal(1, "error limit reached, test %s seed %0d", test_name, seed);
    end
  endfunction

  function automatic int urange(int low, int high);
    if (high <= low) return low;
    return int'($urandom_range(32'(low), 32'(high)));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(0, 99)) < percent;
  endfunction

  function automatic cfg_t reset_cfg();
    cfg_t cfg;
    cfg              = '0;
    cfg.width        = DIM_W'(64);
    cfg.height       = DIM_W'(64);
    cfg.depth        = DEPTH_8;
    cfg.block16      = 1'b1;
    cfg.search_range = RANGE_W'(16);
    cfg.hist_depth   = 3'd5;
    cfg.excl_mult    = 8'd48;
    cfg.cut_fraction = 8'd128;
    cfg.penalty      = 8'd0;
    cfg.weight       = 9'd256;
    cfg.angles       = ANGLES_W'(1);
    return cfg;
  endfunction

  // ===========================================================================
  // Reference rules
  // ===========================================================================

  function automatic bit tag_busy(int frame);
    return !(frames[frame].emitted && frames[frame].writes_done);
  endfunction

  function automatic bit frame_refers_slot(int frame, int slot);
    for (int k = 0; k < frames[frame].num_refs; k++)
    if (frames[frame].refs[k] >= 0 && frames[frame].refs[k] % NUM_SLOTS == slot) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int angles_of(cfg_t cfg);
    return cfg.angles >= 2 && cfg.angles <= MAX_ANGLES ? int'(cfg.angles) : 1;
  endfunction

  // holds on the start of frame of a frame number under set cfg
  function automatic int wait_mask(int number, cfg_t cfg);
    int mask;
    int slot;
    int tag;
    mask = 0;
    slot = number % NUM_SLOTS;
    tag  = number % NUM_CTX;

    if (slot_writer[slot] >= 0 && !frames[slot_writer[slot]].writes_done)
      mask |= 1 << WAIT_SLOT_WRITE;
    foreach (frames[m])
    if (!frames[m].filtered && frame_refers_slot(m, slot)) mask |= 1 << WAIT_SLOT_REF;
    if (reads_open[slot] > 0) mask |= 1 << WAIT_SLOT_READ;
    if (tag_frame[tag] >= 0 && tag_busy(tag_frame[tag])) mask |= 1 << WAIT_TAG;
    if (number >= 2 && !frames[number-2].decided) mask |= 1 << WAIT_DECISION;

    if (number >= 1 && base_differs(cfg, frames[number-1].cfg)) begin
      foreach (frames[m]) if (!frames[m].emitted || !frames[m].writes_done) mask |= 1 << WAIT_DRAIN;
      for (int s = 0; s < NUM_SLOTS; s++) if (reads_open[s] > 0) mask |= 1 << WAIT_DRAIN;
    end
    return mask;
  endfunction

  function automatic string wait_name(int bit_index);
    case (bit_index)
      WAIT_ENABLE:     return "enable";
      WAIT_CONFIG:     return "no committed set";
      WAIT_SLOT_WRITE: return "slot writes";
      WAIT_SLOT_REF:   return "slot referenced";
      WAIT_SLOT_READ:  return "slot read in flight";
      WAIT_TAG:        return "tag busy";
      WAIT_DECISION:   return "scene-cut decision";
      default:         return "drain for base change";
    endcase
  endfunction

  function automatic string mask_text(int mask);
    string text;
    text = "";
    for (int b = 0; b < NUM_WAITS; b++)
    if (mask[b]) text = {text, text == "" ? "" : ", ", wait_name(b)};
    return text == "" ? "none" : text;
  endfunction

  function automatic ctx_t ctx_expected(int number);
    ctx_t ctx;
    ctx          = '0;
    ctx.valid    = 1'b1;
    ctx.frame    = FRAME_W'(number);
    ctx.cfg      = frames[number].cfg;
    ctx.geom     = geom_expected(frames[number].cfg);
    ctx.slot     = SLOT_W'(frames[number].slot);
    ctx.num_refs = 3'(frames[number].num_refs);
    ctx.steer    = STEER_W'(frames[number].steer);
    for (int k = 0; k < NUM_REFS; k++) begin
      ctx.ref_avail[k] = k < frames[number].num_refs && frames[number].refs[k] >= 0;
      if (ctx.ref_avail[k]) ctx.ref_slot[k] = SLOT_W'(frames[number].refs[k] % NUM_SLOTS);
    end
    return ctx;
  endfunction

  function automatic snap_t snap_now();
    snap_t snap;
    snap.frame_count = frames.size() % (1 << FRAME_W);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      snap.commit[s]            = '0;
      snap.commit[s].pix_rows   = BY_W'(rows_acked[s][WR_STRIP]);
      snap.commit[s].dec_rows   = BY_W'(rows_acked[s][WR_DEC]);
      snap.commit[s].field_rows = BY_W'(rows_acked[s][WR_FIELD]);
      snap.commit[s].failed     = slot_failed[s];
      snap.commit[s].fail_row   = slot_failed[s] ? BY_W'(slot_fail_row[s]) : '0;
    end
    return snap;
  endfunction

  function automatic bit commit_matches(slot_commit_t got, slot_commit_t exp);
    return got.pix_rows == exp.pix_rows && got.dec_rows == exp.dec_rows &&
        got.field_rows == exp.field_rows && got.failed == exp.failed &&
        (!exp.failed || got.fail_row == exp.fail_row);
  endfunction

  function automatic string commit_text(slot_commit_t value);
    return $sformatf(
        "pix %0d dec %0d field %0d failed %0d fail_row %0d",
        value.pix_rows,
        value.dec_rows,
        value.field_rows,
        value.failed,
        value.fail_row
    );
  endfunction

  // ===========================================================================
  // Events: every cause has exactly one pulse within LAG cycles
  // ===========================================================================

  function automatic string event_name(int bit_index);
    case (bit_index)
      EV_FRAME_DONE: return "FRAME_DONE";
      EV_SCENE_CUT:  return "SCENE_CUT";
      EV_LENGTH_ERR: return "LENGTH_ERR";
      EV_READ_ERR:   return "READ_ERR";
      EV_WRITE_ERR:  return "WRITE_ERR";
      EV_CONFIG_ERR: return "CONFIG_ERR";
      EV_ANGLE_ERR:  return "ANGLE_ERR";
      default:       return "STATS_READY";
    endcase
  endfunction

  function automatic void add_cause(int bit_index);
    cause_cycles[bit_index].push_back(cycle);
  endfunction

  // Only CONFIG_ERR, READ_ERR and WRITE_ERR must come from the sequencer. The other
  // bits are checked the same way once the sequencer is seen to drive them.
  function automatic void match_events(longint upto, bit at_reset);
    for (int b = 0; b < NUM_EVENTS; b++) begin
      bit     must;
      longint causes[$];
      longint pulses[$];
      must   = b == EV_CONFIG_ERR || b == EV_READ_ERR || b == EV_WRITE_ERR || b == EV_ANGLE_ERR;
      causes = cause_cycles[b];
      pulses = pulse_cycles[b];
      if (pulses.size() > 0) event_driven[b] = 1'b1;
      if (!must && pulses.size() == 0) begin
        cause_cycles[b].delete();
        pulse_cycles[b].delete();
        continue;
      end
      foreach (pulses[p]) begin
        int found;
        found = -1;
        foreach (causes[c]) begin
          // The steering check is step 4 of a start of frame, so it may come
          // before the grant by as long as the request waited for its slot.
          if (b == EV_ANGLE_ERR ? angle_from[c] <= pulses[p] && causes[c] >= pulses[p] - LAG :
              causes[c] <= pulses[p] && causes[c] >= pulses[p] - LAG) begin
            found = c;
            break;
          end
        end
        if (found < 0)
          fail($sformatf("o_events %s pulse at cycle %0d has no cause", event_name(b), pulses[p]));
        else begin
          causes.delete(found);
          if (b == EV_ANGLE_ERR) angle_from.delete(found);
        end
      end
      // a reset may swallow the pulse of a cause in its last LAG cycles
      foreach (causes[c])
      if (!at_reset || causes[c] < upto - LAG)
        fail($sformatf("o_events %s missing for its cause at cycle %0d", event_name(b), causes[c]));
      cause_cycles[b].delete();
      pulse_cycles[b].delete();
    end
    angle_from.delete();
  endfunction

  // ===========================================================================
  // Reset of the reference
  // ===========================================================================

  function automatic void model_reset();
    match_events(cycle, 1'b1);
    frames.delete();
    history.delete();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_writer[s]   = -1;
      slot_failed[s]   = 1'b0;
      slot_fail_row[s] = 0;
      reads_open[s]    = 0;
      for (int q = 0; q < NUM_WR; q++) rows_acked[s][q] = 0;
    end
    for (int t = 0; t < NUM_CTX; t++) tag_frame[t] = -1;
    have_committed = 1'b0;
    committed      = '0;
    model_active   = 1'b0;
    active_cycle   = cycle;
    verdicts.delete();
    verdict_text.delete();
    prev_malformed  = 1'b0;
    prev_extra      = 1'b0;
    req_open        = 1'b0;
    rd_record_exp   = '0;
    rd_record_cycle = cycle;
    wr_record_any   = 1'b0;
    wr_record_exp   = '0;
    wr_record_cycle = cycle;
    exp_descs.delete();
    bsums_taken.delete();
    desc_held = 1'b0;
    snaps.delete();
    grant_seen      = 1'b0;
    commit_clear    = 1'b0;
    flush_clear     = 1'b0;
    refused_seen    = 1'b0;
    bsum_xfer       = 1'b0;
    descs_taken_new = 0;
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================

  function automatic int frame_of_ctx(logic [CTX_W-1:0] ctx, string what);
    int frame;
    frame = tag_frame[ctx];
    if (frame < 0) fail($sformatf("%s names context %0d, which holds no frame", what, ctx));
    return frame;
  endfunction

  function automatic void observe_request();
    if (sof_req && !req_open) begin
      req_open          = 1'b1;
      req_start         = cycle;
      req_enable_seen   = 1'b0;
      req_commit_due    = 1'b0;
      req_flush_due     = 1'b0;
      req_commit_taken  = 1'b0;
      req_flush_taken   = 1'b0;
      req_wait_mask     = 0;
      eligible_run      = 0;
      req_late_reported = 1'b0;
    end
    if (req_open && enable && !req_enable_seen) begin
      req_enable_seen = 1'b1;
      req_commit_due  = commit_pending;
      req_flush_due   = flush_pending;
    end
  endfunction

  // The take marks the cycle the live set is sampled. The verdict of a failing
  // set may follow it by up to CHECK_LAG cycles, as a refusal pulse of its own.
  function automatic void observe_commit();
    string why;
    bit    pass;
    if (commit_taken) begin
      last_progress = cycle;
      if (!commit_pending) fail("o_commit_taken without a pending commit");
      if (!sof_req) fail("commit taken while no start of frame waits");
      if (!enable) fail("commit taken while ENABLE is low");
      pass = commit_passes(cfg_live, why);
      if (pass) begin
        committed      = cfg_live;
        have_committed = 1'b1;
        model_active   = 1'b1;
        active_cycle   = cycle;
        commits_ok++;
      end else begin
        verdicts.push_back(cycle);
        verdict_text.push_back($sformatf("%s (%s)", why, cfg_text(cfg_live)));
      end
      if (verbose)
        $display(
            "cycle %0d commit %s: %s %s", cycle, pass ? "passes" : "fails", cfg_text(cfg_live), why
        );
      req_commit_taken = 1'b1;
      commit_clear     = 1'b1;
    end

    if (commit_refused) begin
      if (verdicts.size() == 0)
        fail($sformatf(
             "o_commit_refused with no failing commit taken in the last %0d cycles (%s)",
             CHECK_LAG,
             cfg_text(
                 committed
             )
             ));
      else begin
        void'(verdicts.pop_front());
        void'(verdict_text.pop_front());
      end
      add_cause(EV_CONFIG_ERR);
      commits_refused++;
      refused_seen = 1'b1;
    end
    if (verdicts.size() > 0 && cycle > verdicts[0] + CHECK_LAG) begin
      fail($sformatf(
           "commit of a failing set not refused within %0d cycles: %s", CHECK_LAG, verdict_text[0]
           ));
      void'(verdicts.pop_front());
      void'(verdict_text.pop_front());
    end
  endfunction

  function automatic void observe_flush();
    if (!flush_taken) return;
    if (!flush_pending) fail("o_flush_taken without a pending flush");
    if (!sof_req) fail("flush taken while no start of frame waits");
    req_flush_taken = 1'b1;
    flush_clear     = 1'b1;
  endfunction

  function automatic void observe_ack();
    int slot;
    int requester;
    int frame;
    if (!wr_ack_valid) return;
    last_progress = cycle;
    slot          = wr_ack.slot;
    requester     = wr_ack.requester;
    frame         = slot_writer[slot];
    if (frame < 0) begin
      fail($sformatf("testbench: write ack for slot %0d with no frame", slot));
      return;
    end
    if (wr_ack.row_last) rows_acked[slot][requester]++;
    if (wr_ack.error) begin
      if (!slot_failed[slot] || int'(wr_ack.row) < slot_fail_row[slot])
        slot_fail_row[slot] = wr_ack.row;
      slot_failed[slot]   = 1'b1;
      wr_record_any       = 1'b1;
      wr_record_exp       = '0;
      wr_record_exp.frame = FRAME_W'(frame);
      wr_record_exp.slot  = SLOT_W'(slot);
      wr_record_exp.resp  = wr_ack.resp;
      wr_record_cycle     = cycle;
      add_cause(EV_WRITE_ERR);
      write_errors++;
    end
    if (rows_acked[slot][WR_STRIP] == int'(frames[frame].layout.blocks_y) &&
        rows_acked[slot][WR_DEC] == int'(frames[frame].layout.blocks_y) &&
        rows_acked[slot][WR_FIELD] == int'(frames[frame].layout.blocks_y))
      frames[frame].writes_done = 1'b1;
  endfunction

  function automatic void observe_progress();
    int frame;
    if (rd_done) begin
      last_progress = cycle;
      if (reads_open[rd_done_slot] == 0) fail("testbench: read done with none open");
      else reads_open[rd_done_slot]--;
    end
    if (scene_cut_valid) begin
      last_progress = cycle;
      frame = frame_of_ctx(scene_cut_ctx, "scene-cut decision");
      if (frame >= 0) begin
        frames[frame].decided = 1'b1;
        frames[frame].cut     = scene_cut;
      end
      if (scene_cut) add_cause(EV_SCENE_CUT);
      add_cause(EV_STATS_READY);
    end
    if (frame_filtered) begin
      last_progress = cycle;
      frame = frame_of_ctx(frame_filtered_ctx, "frame filtered");
      if (frame >= 0) frames[frame].filtered = 1'b1;
    end
    if (frame_emitted) begin
      last_progress = cycle;
      frame = frame_of_ctx(frame_emitted_ctx, "frame emitted");
      if (frame >= 0) frames[frame].emitted = 1'b1;
      add_cause(EV_FRAME_DONE);
      if (verbose) $display("cycle %0d frame %0d emitted", cycle, frame);
    end
    if (frame_end) begin
      frame = frame_of_ctx(frame_end_ctx, "frame end");
      if (frame >= 0) begin
        frames[frame].ended     = 1'b1;
        frames[frame].malformed = frame_malformed;
        if (frame_malformed) begin
          prev_malformed = 1'b1;
          add_cause(EV_LENGTH_ERR);
        end else if (!frames[frame].no_history) begin
          history.push_front(frame);
          if (history.size() > NUM_REFS) void'(history.pop_back());
        end
      end
    end
    if (extra_lines) begin
      prev_extra = 1'b1;
      add_cause(EV_LENGTH_ERR);
    end
  endfunction

  // ===========================================================================
  // Steered-angle sequence, K of 2 or more
  // ===========================================================================

  // Applied after the flush causes and the scene-cut drop. References are the
  // list frames within distance K - 1, at position distance - 1. A frame whose
  // slot failed keeps its place in the list, so a gap is an error.
  function automatic void angle_rule(int number, ref frame_rec_t rec);
    int angles;
    int expected;
    int distance;
    int outcome;
    angles = angles_of(rec.cfg);
    if (rec.steer >= angles) begin
      outcome        = ANGLE_RANGE;
      rec.no_history = 1'b1;
    end else if (history.size() == 0) outcome = ANGLE_FIRST;
    else begin
      distance = number - history[0];
      expected = (frames[history[0]].steer + distance) % angles;
      outcome  = rec.steer == expected ? ANGLE_IN_SEQUENCE : ANGLE_BREAK;
    end
    cover_angle[outcome]++;
    last_outcome = outcome;
    if (outcome == ANGLE_BREAK || outcome == ANGLE_RANGE) begin
      history.delete();
      add_cause(EV_ANGLE_ERR);
      angle_from.push_back(req_start);
    end

    rec.num_refs = 0;
    for (int k = 0; k < NUM_REFS; k++) rec.refs[k] = -1;
    foreach (history[i]) begin
      distance = number - history[i];
      if (distance <= angles - 1) begin
        rec.refs[distance-1] = history[i];
        if (distance > rec.num_refs) rec.num_refs = distance;
      end
    end
    for (int k = 0; k < rec.num_refs; k++) begin
      if (rec.refs[k] < 0) begin
        cover_gaps++;
        last_gap = 1'b1;
        break;
      end
    end
    for (int k = 0; k < rec.num_refs; k++) begin
      if (rec.refs[k] >= 0 && slot_failed[rec.refs[k] % NUM_SLOTS] &&
          slot_writer[rec.refs[k] % NUM_SLOTS] == rec.refs[k]) begin
        failed_refs++;
        break;
      end
    end
  endfunction

  // No two frames of one steering index among a frame and its references.
  function automatic void check_angles_distinct(int number);
    ctx_t got;
    int   seen [$];
    got = ctx_table[sof_ctx];
    seen.push_back(int'(got.steer));
    for (int k = 0; k < NUM_REFS; k++) begin
      int frame;
      if (!got.ref_avail[k]) continue;
      frame = number - 1 - k;
      if (frame < 0) begin
        fail($sformatf("frame %0d marks a reference at distance %0d, before frame 0", number, k + 1));
        continue;
      end
      foreach (seen[i])
      if (seen[i] == frames[frame].steer)
        fail($sformatf("frame %0d references two frames of steering index %0d (distance %0d)",
                       number, seen[i], k + 1));
      seen.push_back(frames[frame].steer);
    end
  endfunction

  function automatic void observe_grant();
    int         number;
    int         mask;
    int         slot;
    int         dropped;
    bit         flush;
    frame_rec_t rec;
    ctx_t       expected;
    string      diff;
    if (!sof_grant) return;
    last_progress = cycle;
    number = frames.size();
    if (!sof_req) begin
      fail("o_sof_grant without i_sof_req");
      return;
    end
    if (!enable) fail($sformatf("frame %0d granted while ENABLE is low", number));
    if (!have_committed) begin
      fail($sformatf("frame %0d granted with no committed set", number));
      return;
    end
    if (req_commit_due && !req_commit_taken)
      fail($sformatf("frame %0d granted without taking the pending commit", number));
    if (req_flush_due && !req_flush_taken)
      fail($sformatf("frame %0d granted without taking the pending flush", number));

    mask = wait_mask(number, committed);
    if (mask != 0) fail($sformatf("frame %0d granted while held: %s", number, mask_text(mask)));
    for (int b = 0; b < NUM_WAITS; b++) if (req_wait_mask[b]) cover_wait[b]++;

    // flush causes
    flush = 1'b0;
    if (req_flush_taken) begin
      flush = 1'b1;
      cover_flush[FLUSH_REQUEST]++;
    end
    if (number >= 1 && size_differs(committed, frames[number-1].cfg)) begin
      flush = 1'b1;
      cover_flush[FLUSH_SIZE]++;
    end
    if (number >= 1 && base_differs(committed, frames[number-1].cfg)) begin
      flush = 1'b1;
      cover_flush[FLUSH_BASE]++;
    end
    if (prev_malformed) begin
      flush = 1'b1;
      cover_flush[FLUSH_MALFORMED]++;
    end
    if (prev_extra) begin
      flush = 1'b1;
      cover_flush[FLUSH_EXTRA]++;
    end
    if (number >= 1 && committed.angles != frames[number-1].cfg.angles) begin
      flush = 1'b1;
      cover_flush[FLUSH_ANGLES]++;
    end
    if (flush) history.delete();

    // scene cut of frame number-2
    if (number >= 2 && frames[number-2].cut) begin
      dropped = 0;
      for (int i = history.size() - 1; i >= 0; i--)
      if (history[i] < number - 2) begin
        history.delete(i);
        dropped++;
      end
      if (dropped > 0) cut_drops++;
    end

    slot         = number % NUM_SLOTS;
    rec          = '{cfg: '0, default: 0};
    rec.ctx      = number % NUM_CTX;
    rec.slot     = slot;
    rec.cfg      = committed;
    rec.layout   = layout_of(committed);
    rec.steer    = int'(sof_steer);
    last_outcome = ANGLE_FIRST;
    last_gap     = 1'b0;
    if (angles_of(committed) == 1) begin
      rec.num_refs = int'(committed.hist_depth) - 1;
      if (history.size() < rec.num_refs) rec.num_refs = history.size();
      for (int k = 0; k < NUM_REFS; k++) rec.refs[k] = k < rec.num_refs ? history[k] : -1;
    end else begin
      angle_rule(number, rec);
    end
    rec.grant_cycle = cycle;
    frames.push_back(rec);
    cover_refs[rec.num_refs]++;
    cover_angles_k[angles_of(committed)]++;
    angle_cov.sample_grant(angles_of(committed), last_outcome, rec.num_refs, last_gap);

    slot_writer[slot]   = number;
    slot_failed[slot]   = 1'b0;
    slot_fail_row[slot] = 0;
    for (int q = 0; q < NUM_WR; q++) rows_acked[slot][q] = 0;
    tag_frame[rec.ctx] = number;
    prev_malformed     = 1'b0;
    prev_extra         = 1'b0;
    req_open           = 1'b0;
    grants++;

    if (angles_of(committed) >= 2) check_angles_distinct(number);
    if (sof_ctx != CTX_W'(rec.ctx))
      fail($sformatf("frame %0d granted with context %0d, expected %0d", number, sof_ctx, rec.ctx));
    expected = ctx_expected(number);
    diff     = ctx_diff(ctx_table[sof_ctx], expected);
    if (diff != "")
      fail($sformatf(
           "frame %0d context %0d at grant (%s, refs %0d): %s",
           number,
           sof_ctx,
           cfg_text(
               committed
           ),
           rec.num_refs,
           diff
           ));
    if (verbose)
      $display(
          "cycle %0d grant frame %0d K %0d index %0d ctx %0d slot %0d refs %0d [%0d %0d %0d %0d] waited %0d (%s)",
          cycle,
          number,
          angles_of(committed),
          rec.steer,
          rec.ctx,
          slot,
          rec.num_refs,
          rec.refs[0],
          rec.refs[1],
          rec.refs[2],
          rec.refs[3],
          cycle - req_start,
          mask_text(
              req_wait_mask
          )
      );
    grant_seen  = 1'b1;
    grant_frame = number;
  endfunction

  function automatic void observe_reads();
    int        frame;
    err_info_t record;
    if (rd_issue) begin
      reads_open[rd_issue_slot]++;
      if (reads_open[rd_issue_slot] > max_open_reads) max_open_reads = reads_open[rd_issue_slot];
    end
    if (rd_err_valid) begin
      // charged to the frame the error names, whatever its tag now holds
      frame = int'(rd_err.frame);
      if (tag_frame[rd_err.ctx] != frame) late_errors++;
      record           = '0;
      record.frame     = FRAME_W'(frame);
      record.ref_index = rd_err.requester < NUM_REFS ? REF_W'(rd_err.requester) : '0;
      record.slot      = rd_err.slot;
      record.resp      = rd_err.resp;
      rd_record_exp    = record;
      rd_record_cycle  = cycle;
      add_cause(EV_READ_ERR);
      read_errors++;
      requester_errors[rd_err.requester]++;
    end
  endfunction

  function automatic void observe_row();
    int    frame;
    int    blocks_x;
    desc_t item;
    if (!row_done) return;
    last_progress = cycle;
    frame = frame_of_ctx(row.ctx, "row done");
    if (frame < 0) return;
    blocks_x = frames[frame].layout.blocks_x;
    for (int bx = 0; bx < blocks_x; bx++) begin
      item            = '0;
      item.ctx        = row.ctx;
      item.rowseq     = row.rowseq;
      item.lb_line    = row.lb_line;
      item.bx         = BX_W'(bx);
      item.by         = row.by;
      item.row_last   = bx == blocks_x - 1;
      item.frame_last = row.frame_last && bx == blocks_x - 1;
      exp_descs.push_back(item);
    end
  endfunction

  function automatic void observe_desc();
    desc_t exp;
    if (bsum_valid && bsum_ready) begin
      bsums_taken.push_back(bsum);
      bsum_xfer = 1'b1;
    end

    if (desc_held) begin
      if (!desc_valid)
        fail($sformatf("o_desc_valid dropped while stalled: %s", desc_text(desc_held_value)));
      else if (desc != desc_held_value)
        fail(
            $sformatf(
            "o_desc changed while stalled: %s, then %s", desc_text(desc_held_value), desc_text(desc)
            ));
    end
    desc_held = desc_valid && !desc_ready;
    desc_held_value = desc;

    if (!(desc_valid && desc_ready)) return;
    last_progress = cycle;
    descs_taken_new++;
    descs_checked++;
    if (exp_descs.size() == 0) begin
      fail($sformatf("descriptor with no row waiting: %s", desc_text(desc)));
      return;
    end
    exp = exp_descs.pop_front();
    if (bsums_taken.size() == 0)
      fail($sformatf("descriptor before its block sum: %s", desc_text(desc)));
    else exp.block_sum = bsums_taken.pop_front();
    if (desc.ctx != exp.ctx || desc.rowseq != exp.rowseq || desc.lb_line != exp.lb_line ||
        desc.bx != exp.bx || desc.by != exp.by || desc.row_last != exp.row_last ||
        desc.frame_last != exp.frame_last || desc.block_sum != exp.block_sum)
      fail($sformatf("descriptor: got %s, expected %s", desc_text(desc), desc_text(exp)));
    if (desc.vec != '0 || desc.coarse != '0 || desc.sad_valid != '0)
      fail($sformatf(
           "descriptor %s carries vectors or SAD flags (vec 0x%0h coarse 0x%0h sad_valid %b)",
           desc_text(
               desc
           ),
           desc.vec,
           desc.coarse,
           desc.sad_valid
           ));
  endfunction

  function automatic void check_liveness();
    cfg_t  cfg;
    bit    have;
    int    mask;
    string why;
    if (!req_open) return;
    have = have_committed;
    cfg  = committed;
    if (enable && commit_pending && commit_passes(cfg_live, why)) begin
      have = 1'b1;
      cfg  = cfg_live;
    end
    mask = 0;
    if (!enable) mask |= 1 << WAIT_ENABLE;
    if (!have) mask |= 1 << WAIT_CONFIG;
    else mask |= wait_mask(frames.size(), cfg);
    req_wait_mask |= mask;
    if (mask == 0) eligible_run++;
    else eligible_run = 0;
    if (eligible_run > GRANT_SLACK && !req_late_reported) begin
      fail($sformatf(
           "frame %0d not granted %0d cycles after every hold was released (%s)",
           frames.size(),
           GRANT_SLACK,
           cfg_text(
               cfg
           )
           ));
      req_late_reported = 1'b1;
    end
  endfunction

  function automatic void check_contexts();
    string diff;
    for (int t = 0; t < NUM_CTX; t++) begin
      int frame;
      frame = tag_frame[t];
      if (frame < 0 || !tag_busy(
              frame
          ) || frames[frame].grant_cycle == cycle || frames[frame].ctx_reported)
        continue;
      diff = ctx_diff(ctx_table[t], ctx_expected(frame));
      if (diff != "") begin
        fail($sformatf("context %0d of frame %0d changed while in use: %s", t, frame, diff));
        frames[frame].ctx_reported = 1'b1;
      end
    end
  endfunction

  function automatic void check_lagged();
    bit found;
    snaps.push_front(snap_now());
    if (snaps.size() > LAG + 1) void'(snaps.pop_back());

    found = 1'b0;
    foreach (snaps[i]) if (int'(frame_count) == snaps[i].frame_count) found = 1'b1;
    if (!found)
      fail($sformatf("o_frame_count %0d, expected %0d", frame_count, snaps[0].frame_count));

    if (active && !model_active) fail("o_active set with no set committed");
    if (!active && model_active && cycle > active_cycle + CHECK_LAG)
      fail($sformatf("o_active still low %0d cycles after a commit passed", CHECK_LAG));

    for (int s = 0; s < NUM_SLOTS; s++) begin
      found = 1'b0;
      foreach (snaps[i]) if (commit_matches(slot_commit[s], snaps[i].commit[s])) found = 1'b1;
      if (!found)
        fail($sformatf(
             "o_slot_commit[%0d] %s, expected %s",
             s,
             commit_text(
                 slot_commit[s]
             ),
             commit_text(
                 snaps[0].commit[s]
             )
             ));
    end
  endfunction

  function automatic void check_records();
    for (int b = 0; b < NUM_EVENTS; b++) begin
      if (events[b]) begin
        pulse_cycles[b].push_back(cycle);
        if (verbose) $display("cycle %0d event %s", cycle, event_name(b));
      end
    end

    if (cycle > rd_record_cycle + LAG && read_err_info != rd_record_exp)
      fail($sformatf(
           "READ_ERR record frame %0d ref %0d slot %0d resp %0d, expected frame %0d ref %0d slot %0d resp %0d",
           read_err_info.frame,
           read_err_info.ref_index,
           read_err_info.slot,
           read_err_info.resp,
           rd_record_exp.frame,
           rd_record_exp.ref_index,
           rd_record_exp.slot,
           rd_record_exp.resp
           ));
    if (cycle > wr_record_cycle + LAG) begin
      if (!wr_record_any) begin
        if (write_err_info != '0) fail("WRITE_ERR record not zero before any write error");
      end else if (write_err_info.frame != wr_record_exp.frame ||
                   write_err_info.slot != wr_record_exp.slot ||
                   write_err_info.resp != wr_record_exp.resp)
        fail($sformatf(
             "WRITE_ERR record frame %0d slot %0d resp %0d, expected %0d %0d %0d",
             write_err_info.frame,
             write_err_info.slot,
             write_err_info.resp,
             wr_record_exp.frame,
             wr_record_exp.slot,
             wr_record_exp.resp
             ));
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (rst_low_cycles == 0) model_reset();
      else if (sof_grant || desc_valid || commit_taken || commit_refused || flush_taken || events != '0)
        fail($sformatf(
             "output high in reset: grant %0d desc %0d commit %0d/%0d flush %0d events %b",
             sof_grant,
             desc_valid,
             commit_taken,
             commit_refused,
             flush_taken,
             events
             ));
      rst_low_cycles++;
    end else begin
      if (rst_low_cycles > 0) begin
        for (int t = 0; t < NUM_CTX; t++)
        if (ctx_table[t].valid) fail($sformatf("context %0d valid after reset", t));
      end
      rst_low_cycles = 0;
      observe_request();
      observe_commit();
      observe_flush();
      observe_ack();
      observe_progress();
      observe_grant();
      observe_reads();
      observe_row();
      observe_desc();
      check_liveness();
      check_contexts();
      check_lagged();
      check_records();
    end

    if (cycle - last_progress > WATCHDOG || cycle > MAX_CYCLES) begin
      fail($sformatf(
           "watchdog: no progress for %0d cycles; start of frame open %0d, holds: %s",
           cycle - last_progress,
           req_open,
           req_open ? mask_text(
               wait_mask(frames.size(), committed)
           ) : "none"
           ));
      $display("TEST FAILED %0d errors", errors);
      $fatal(1, "watchdog, test %s seed %0d", test_name, seed);
    end
  end

  `include "tb_seq_drive.svh"
  `include "tb_seq_tests.svh"

  // ===========================================================================
  // Sequence and final checks
  // ===========================================================================

  function automatic void check_end();
    match_events(cycle, 1'b0);
    if (exp_descs.size() != 0) fail($sformatf("%0d descriptors never issued", exp_descs.size()));
    if (bsums_taken.size() != 0)
      fail($sformatf("%0d block sums taken and never used", bsums_taken.size()));
    foreach (frames[m])
    if (!frames[m].emitted || !frames[m].writes_done)
      fail($sformatf("frame %0d not finished at the end", m));
    for (int s = 0; s < NUM_SLOTS; s++)
    if (reads_open[s] != 0) fail("testbench: reads open at the end");

    for (int b = 0; b < NUM_WAITS; b++)
    if (cover_wait[b] < need_wait[b])
      fail($sformatf(
           "goal not reached: %0d starts of frame held by %s, %0d needed",
           cover_wait[b],
           mask_text(
               1 << b
           ),
           need_wait[b]
           ));
    for (int c = 0; c < NUM_FLUSHES; c++)
    if (cover_flush[c] < need_flush[c])
      fail($sformatf(
           "goal not reached: flush cause %0d seen %0d times, %0d needed",
           c,
           cover_flush[c],
           need_flush[c]
           ));
    for (int r = 0; r <= NUM_REFS; r++)
    if (cover_refs[r] < need_refs[r])
      fail($sformatf(
           "goal not reached: %0d frames with %0d references, %0d needed",
           cover_refs[r],
           r,
           need_refs[r]
           ));
    if (read_errors < need_read_errors)
      fail($sformatf("goal not reached: %0d read errors", read_errors));
    if (late_errors < need_late_errors)
      fail($sformatf(
           "goal not reached: %0d read errors after the frame's tag was given again", late_errors));
    if (write_errors < need_write_errors)
      fail($sformatf("goal not reached: %0d write errors", write_errors));
    if (cut_drops < need_cut_drops)
      fail($sformatf("goal not reached: %0d scene-cut drops", cut_drops));
    if (commits_refused < need_refused)
      fail($sformatf("goal not reached: %0d commits refused", commits_refused));
    if (resets < need_resets) fail($sformatf("goal not reached: %0d resets", resets));
    if (max_open_rows < need_open_rows)
      fail($sformatf("goal not reached: %0d rows open at most", max_open_rows));
    for (int r = 0; r < NUM_RD; r++)
    if (requester_errors[r] < need_requester_errors)
      fail($sformatf("goal not reached: %0d read errors of requester %0d", requester_errors[r], r));
    if (max_open_reads < need_open_reads)
      fail($sformatf("goal not reached: %0d read bursts open on one slot at most", max_open_reads));
    if (grants < need_frames) fail($sformatf("goal not reached: %0d frames granted", grants));
    for (int a = 0; a < NUM_ANGLE_CASES; a++)
    if (cover_angle[a] < need_angle[a])
      fail($sformatf("goal not reached: steering outcome %0d seen %0d times, %0d needed", a,
                     cover_angle[a], need_angle[a]));
    for (int k = 1; k <= MAX_ANGLES; k++)
    if (cover_angles_k[k] < need_angles_k[k])
      fail($sformatf("goal not reached: %0d frames at K = %0d, %0d needed", cover_angles_k[k], k,
                     need_angles_k[k]));
    if (cover_gaps != 0) fail($sformatf("testbench: %0d reference lists with a gap", cover_gaps));
    if (failed_refs < need_failed_refs)
      fail($sformatf("goal not reached: %0d frames at K >= 2 referencing a failed slot",
                     failed_refs));
    $display("frames by K 1 to 5: %0d %0d %0d %0d %0d, K changes %0d", cover_angles_k[1],
             cover_angles_k[2], cover_angles_k[3], cover_angles_k[4], cover_angles_k[5],
             cover_flush[FLUSH_ANGLES]);
    $display("steering: in sequence %0d first %0d break %0d range %0d, frames referencing a failed slot %0d",
             cover_angle[0], cover_angle[1], cover_angle[2], cover_angle[3], failed_refs);

    $display("cycles %0d, frames %0d, descriptors %0d, commits %0d passed %0d refused, resets %0d",
             cycle, grants, descs_checked, commits_ok, commits_refused, resets);
    $display(
        "holds seen: enable %0d config %0d slot-writes %0d slot-ref %0d slot-read %0d tag %0d decision %0d drain %0d",
        cover_wait[0], cover_wait[1], cover_wait[2], cover_wait[3], cover_wait[4], cover_wait[5],
        cover_wait[6], cover_wait[7]);
    $display("flushes: request %0d size %0d base %0d malformed %0d extra %0d, scene-cut drops %0d",
             cover_flush[0], cover_flush[1], cover_flush[2], cover_flush[3], cover_flush[4],
             cut_drops);
    $display("frames by references: %0d %0d %0d %0d %0d, read errors %0d, write errors %0d",
             cover_refs[0], cover_refs[1], cover_refs[2], cover_refs[3], cover_refs[4],
             read_errors, write_errors);
    $display("rows open at most %0d, read bursts open on one slot at most %0d", max_open_rows,
             max_open_reads);
    $display("read errors by requester: %0d %0d %0d %0d %0d %0d", requester_errors[0],
             requester_errors[1], requester_errors[2], requester_errors[3], requester_errors[4],
             requester_errors[5]);
    for (int b = 0; b < NUM_EVENTS; b++)
    if (!(b inside {EV_CONFIG_ERR, EV_READ_ERR, EV_WRITE_ERR, EV_ANGLE_ERR}))
      if (event_driven[b]) $display("event %s driven by the sequencer and checked", event_name(b));
      else $display("event %s not driven by the sequencer", event_name(b));
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    verbose = $test$plusargs("verbose");
    process::self().srandom(seed);
    for (int b = 0; b < NUM_WAITS; b++) begin
      need_wait[b]  = 0;
      cover_wait[b] = 0;
    end
    for (int c = 0; c < NUM_FLUSHES; c++) begin
      need_flush[c]  = 0;
      cover_flush[c] = 0;
    end
    for (int r = 0; r <= NUM_REFS; r++) begin
      need_refs[r]  = 0;
      cover_refs[r] = 0;
    end
    for (int b = 0; b < NUM_EVENTS; b++) event_driven[b] = 1'b0;
    for (int r = 0; r < NUM_RD; r++) requester_errors[r] = 0;
    for (int a = 0; a < NUM_ANGLE_CASES; a++) begin
      need_angle[a]  = 0;
      cover_angle[a] = 0;
    end
    for (int k = 0; k <= MAX_ANGLES; k++) begin
      need_angles_k[k]  = 0;
      cover_angles_k[k] = 0;
    end
    cfg_live = reset_cfg();
    good_cfg = reset_cfg();
    model_reset();
    drive_reset_state();
    setup_test();
    $display("test %s seed %0d: %0d frames planned", test_name, seed, plans.size());
    started = 1'b1;

    wait (finished);
    check_end();
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
