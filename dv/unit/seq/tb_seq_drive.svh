// =============================================================================
// tb_seq_drive.svh : input stage, pipeline, DMA and register drivers
// =============================================================================

// =============================================================================
// Driver state
// =============================================================================

typedef struct {
  int      frame;
  int      ctx;
  cfg_t    cfg;
  layout_t layout;
  int      num_refs;
  int      ref_slot[NUM_REFS];
  bit      ref_used[NUM_REFS];
  plan_t   plan;
  bit      last_desc;
  int      long_reads;
} run_t;

typedef struct {
  int frame;
  int by;
  int left;
  bit last;
  int lines;
} open_row_t;

typedef enum int {
  ACT_DECISION,
  ACT_FILTERED,
  ACT_EMITTED,
  ACT_RELEASE,
  ACT_RD_DONE,
  ACT_RD_ERR
} act_e;
localparam int NUM_ACTS = 6;

typedef struct {
  longint     due;
  act_e       kind;
  int         frame;
  int         lines;
  int         slot;
  int         requester;
  logic [1:0] resp;
  int         ctx;        // context tag of the frame when the action was scheduled
} action_t;

typedef struct {
  longint     due;
  int         ctx;
  int         slot;
  int         row;
  bit         row_last;
  bit         error;
  logic [1:0] resp;
} ack_item_t;

typedef struct {
  longint           avail;
  logic [SUM_W-1:0] value;
} bsum_item_t;

typedef enum int {
  IN_IDLE,
  IN_GAP,
  IN_REQ,
  IN_ROWS,
  IN_END,
  IN_EXTRA
} in_state_e;

bit         started = 1'b0;
bit         finished = 1'b0;
int         reset_left = 6;
longint     reset_due = -1;
bit         needs_setup = 1'b1;
in_state_e  in_state = IN_IDLE;
plan_t      cur_plan;
int         in_timer = 0;
int         cur_frame = -1;
int         rows_sent = 0;
int         enable_low_left = 0;
int         retry_timer = 0;
int         late_left = 0;
bit         row_pending = 1'b0;
int         row_pending_timer = 0;
int         lines_used = 0;
longint     line_next = 0;
int         rowseq_next = 0;
int         stall_left = 0;
int         idle_cycles = 0;
run_t       runs                  [int];
open_row_t  open_rows             [     $];
action_t    actions               [     $];
ack_item_t  ack_queue             [NUM_WR] [$];
longint     ack_last_due          [NUM_WR];
bsum_item_t bsum_queue            [     $];

// =============================================================================
// Reset of the driven side
// =============================================================================

function automatic void clear_pulses();
  row_done        = 1'b0;
  frame_end       = 1'b0;
  frame_malformed = 1'b0;
  extra_lines     = 1'b0;
  scene_cut_valid = 1'b0;
  scene_cut       = 1'b0;
  frame_filtered  = 1'b0;
  frame_emitted   = 1'b0;
  rd_issue        = 1'b0;
  rd_done         = 1'b0;
  rd_err_valid    = 1'b0;
  wr_ack_valid    = 1'b0;
endfunction

// The memory and the rest of the block reset with the sequencer, so every
// transaction in flight is dropped without an answer.
function automatic void drive_reset_state();
  clear_pulses();
  sof_req        = 1'b0;
  sof_steer      = '0;
  bsum_valid     = 1'b0;
  desc_ready     = 1'b0;
  enable         = 1'b0;
  commit_pending = 1'b0;
  flush_pending  = 1'b0;
  cfg_live       = reset_cfg();
  in_state       = IN_IDLE;
  cur_frame      = -1;
  rows_sent      = 0;
  row_pending    = 1'b0;
  lines_used     = 0;
  line_next      = 0;
  rowseq_next    = 0;
  stall_left     = 0;
  retry_timer    = 0;
  reset_due      = -1;
  needs_setup    = 1'b1;
  runs.delete();
  open_rows.delete();
  actions.delete();
  bsum_queue.delete();
  for (int q = 0; q < NUM_WR; q++) begin
    ack_queue[q].delete();
    ack_last_due[q] = 0;
  end
endfunction

function automatic void begin_reset();
  rst_n      = 1'b0;
  reset_left = urange(2, 6);
  resets++;
  if (verbose) $display("cycle %0d reset for %0d cycles", cycle, reset_left);
  drive_reset_state();
endfunction

// =============================================================================
// Scheduling helpers
// =============================================================================

function automatic void schedule(longint due, act_e kind, int frame, int lines = 0, int slot = 0,
                                 int requester = 0, logic [1:0] resp = 2'b00, int ctx = 0);
  action_t item;
  item.due       = due;
  item.kind      = kind;
  item.frame     = frame;
  item.lines     = lines;
  item.slot      = slot;
  item.requester = requester;
  item.resp      = resp;
  item.ctx       = ctx;
  actions.push_back(item);
endfunction

// One requester answers in request order, so due times never decrease.
function automatic void queue_writes(int frame, int requester, int by);
  int        count;
  int        error_index;
  ack_item_t item;
  count       = urange(1, 3);
  error_index = -1;
  if (runs[frame].plan.write_err_row == by && runs[frame].plan.write_err_requester == requester)
    error_index = urange(0, count - 1);
  for (int i = 0; i < count; i++) begin
    item.due = cycle + urange(knobs.ack_min, knobs.ack_max);
    if (item.due < ack_last_due[requester]) item.due = ack_last_due[requester];
    ack_last_due[requester] = item.due;
    item.ctx                = runs[frame].ctx;
    item.slot               = runs[frame].frame % NUM_SLOTS;
    item.row                = by;
    item.row_last           = i == count - 1;
    item.error              = i == error_index;
    item.resp               = !item.error ? RESP_OKAY : chance(50) ? RESP_SLVERR : RESP_DECERR;
    ack_queue[requester].push_back(item);
  end
endfunction

// =============================================================================
// Register side
// =============================================================================

function automatic void drive_regs();
  if (commit_clear) begin
    commit_pending = 1'b0;
    commit_clear   = 1'b0;
  end
  if (flush_clear) begin
    flush_pending = 1'b0;
    flush_clear   = 1'b0;
  end

  // live-set writes that no commit follows
  if (chance(knobs.churn_pct) || (in_state == IN_REQ && cur_plan.churn)) begin
    cfg_live.penalty      = 8'($urandom);
    cfg_live.excl_mult    = 8'($urandom);
    cfg_live.cut_fraction = 8'($urandom);
    cfg_live.weight       = 9'(urange(0, 256));
  end
endfunction

// =============================================================================
// Input stage
// =============================================================================

function automatic void start_plan();
  cur_plan = plans.pop_front();
  // after a reset the live set is back at its reset value
  if (needs_setup) begin
    if (!cur_plan.commit) begin
      cur_plan.write_cfg = 1'b1;
      cur_plan.cfg       = good_cfg;
      cur_plan.commit    = 1'b1;
    end
    needs_setup = 1'b0;
  end
  if (cur_plan.late == 0) begin
    if (cur_plan.write_cfg) cfg_live = cur_plan.cfg;
    if (cur_plan.commit) commit_pending = 1'b1;
    if (cur_plan.flush) flush_pending = 1'b1;
  end
  late_left = cur_plan.late;
  if (chance(knobs.reset_any_pct)) reset_due = cycle + urange(0, 400);
  enable          = cur_plan.enable_low == 0;
  enable_low_left = cur_plan.enable_low;
  in_timer        = cur_plan.gap;
  in_state        = IN_GAP;
endfunction

function automatic void start_run(int number);
  run_t run;
  if (number >= frames.size()) $fatal(1, "testbench: grant of frame %0d not recorded", number);
  run.frame    = number;
  run.ctx      = sof_ctx;
  run.cfg      = frames[number].cfg;
  run.layout   = frames[number].layout;
  run.num_refs = frames[number].num_refs;
  for (int k = 0; k < NUM_REFS; k++) begin
    run.ref_used[k] = k < run.num_refs && frames[number].refs[k] >= 0;
    run.ref_slot[k] = run.ref_used[k] ? frames[number].refs[k] % NUM_SLOTS : 0;
  end
  run.plan       = cur_plan;
  run.last_desc  = 1'b0;
  run.long_reads = cur_plan.long_reads;
  if (run.plan.write_err_row == -2) begin
    run.plan.write_err_row       = urange(0, run.layout.blocks_y - 1);
    run.plan.write_err_requester = urange(0, NUM_WR - 1);
  end
  if (run.plan.reset_row == -2) run.plan.reset_row = urange(0, run.layout.blocks_y - 1);
  runs[number] = run;
  cur_frame    = number;
  rows_sent    = 0;
  row_pending  = 1'b0;
  in_timer     = urange(knobs.row_gap_min, knobs.row_gap_max);
  in_state     = IN_ROWS;
endfunction

function automatic void push_bsums(int frame, longint avail);
  bsum_item_t item;
  for (int bx = 0; bx < runs[frame].layout.blocks_x; bx++) begin
    item.avail = avail;
    item.value = SUM_W'($urandom);
    bsum_queue.push_back(item);
  end
endfunction

function automatic void pulse_row();
  run_t      run;
  open_row_t open;
  run            = runs[cur_frame];
  row_done       = 1'b1;
  row            = '0;
  row.ctx        = CTX_W'(run.ctx);
  row.by         = BY_W'(rows_sent);
  row.rowseq     = ROWSEQ_W'(rowseq_next);
  row.lb_line    = LB_LINE_W'(line_next % LB_LINES);
  row.frame_last = rows_sent == run.layout.blocks_y - 1;
  rowseq_next++;
  line_next += run.layout.block;
  open.frame = cur_frame;
  open.by    = rows_sent;
  open.left  = run.layout.blocks_x;
  open.last  = row.frame_last;
  open.lines = run.layout.block;
  open_rows.push_back(open);
  if (open_rows.size() > max_open_rows) max_open_rows = open_rows.size();
  queue_writes(cur_frame, WR_STRIP, rows_sent);
  queue_writes(cur_frame, WR_DEC, rows_sent);
  rows_sent++;
  if (run.plan.reset_row >= 0 && rows_sent == run.plan.reset_row + 1)
    reset_due = cycle + urange(0, 40);
  if (rows_sent == run.layout.blocks_y) begin
    in_state = IN_END;
    in_timer = urange(0, 3);
  end else in_timer = urange(knobs.row_gap_min, knobs.row_gap_max);
endfunction

function automatic void drive_input();
  case (in_state)
    IN_IDLE: if (plans.size() > 0) start_plan();

    IN_GAP: begin
      if (in_timer > 0) in_timer--;
      else begin
        sof_req   = 1'b1;
        sof_steer = STEER_W'(cur_plan.steer);
        in_state  = IN_REQ;
      end
    end

    IN_REQ: begin
      if (enable_low_left > 0) begin
        enable_low_left--;
        if (enable_low_left == 0) enable = 1'b1;
      end
      // with no committed set the start of frame waits, so commit a good set
      if (refused_seen) begin
        refused_seen = 1'b0;
        if (!have_committed) retry_timer = 10;
      end
      if (retry_timer > 0) begin
        retry_timer--;
        if (retry_timer == 0) begin
          string why;
          if (!commit_passes(good_cfg, why))
            $fatal(1, "testbench: no passing set to commit (%s)", why);
          cfg_live       = good_cfg;
          commit_pending = 1'b1;
        end
      end
      // software writes while the start of frame already waits, or just after its grant
      if (late_left > 0) begin
        late_left--;
        if (late_left == 0 || grant_seen) begin
          late_left = 0;
          if (cur_plan.write_cfg) cfg_live = cur_plan.cfg;
          if (cur_plan.commit) commit_pending = 1'b1;
          if (cur_plan.flush) flush_pending = 1'b1;
        end
      end
      if (grant_seen) begin
        grant_seen = 1'b0;
        sof_req    = 1'b0;
        sof_steer  = STEER_W'(cur_plan.steer + 3);
        start_run(grant_frame);
      end
    end

    IN_ROWS: begin
      if (row_pending) begin
        if (row_pending_timer > 0) row_pending_timer--;
        else begin
          row_pending = 1'b0;
          pulse_row();
        end
      end else if (in_timer > 0) in_timer--;
      else if (open_rows.size() < knobs.row_limit &&
               lines_used + runs[cur_frame].layout.block <= knobs.lb_lines) begin
        // block sums may lead or trail the row pulse by a few cycles
        lines_used += runs[cur_frame].layout.block;
        if (chance(50)) begin
          push_bsums(cur_frame, cycle);
          row_pending_timer = urange(0, 2);
        end else begin
          push_bsums(cur_frame, cycle + urange(0, 3));
          row_pending_timer = 0;
        end
        if (row_pending_timer == 0) pulse_row();
        else row_pending = 1'b1;
      end
    end

    IN_END: begin
      if (in_timer > 0) in_timer--;
      else begin
        frame_end       = 1'b1;
        frame_end_ctx   = CTX_W'(runs[cur_frame].ctx);
        frame_malformed = runs[cur_frame].plan.malformed;
        if (runs[cur_frame].plan.extra_lines) begin
          in_state = IN_EXTRA;
          in_timer = urange(1, 6);
        end else in_state = IN_IDLE;
      end
    end

    IN_EXTRA: begin
      if (in_timer > 0) in_timer--;
      else begin
        extra_lines = 1'b1;
        in_state    = IN_IDLE;
      end
    end

    default: in_state = IN_IDLE;
  endcase
endfunction

function automatic void drive_bsum();
  if (bsum_xfer) begin
    bsum_xfer  = 1'b0;
    bsum_valid = 1'b0;
    void'(bsum_queue.pop_front());
  end
  if (!bsum_valid && bsum_queue.size() > 0 && bsum_queue[0].avail <= cycle && chance(
          knobs.bsum_valid_pct
      )) begin
    bsum_valid = 1'b1;
    bsum       = bsum_queue[0].value;
  end
endfunction

// =============================================================================
// Confidence unit, filter and emitter
// =============================================================================

function automatic void drive_pipeline();
  int best[NUM_ACTS];
  int doomed[$];

  // rows whose descriptors have all been taken
  while (descs_taken_new > 0) begin
    descs_taken_new--;
    if (open_rows.size() == 0) break;
    open_rows[0].left--;
    if (open_rows[0].left == 0) begin
      open_row_t done_row;
      done_row = open_rows.pop_front();
      if (runs.exists(done_row.frame)) begin
        queue_writes(done_row.frame, WR_FIELD, done_row.by);
        if (done_row.last) begin
          runs[done_row.frame].last_desc = 1'b1;
          schedule(cycle + urange(knobs.decision_min, knobs.decision_max
                   ) + runs[done_row.frame].plan.decision_hold, ACT_DECISION, done_row.frame);
        end
        schedule(cycle + urange(knobs.release_min, knobs.release_max), ACT_RELEASE, done_row.frame,
                 done_row.lines);
      end
    end
  end

  // the earliest due action of each kind, one a cycle
  for (int k = 0; k < NUM_ACTS; k++) best[k] = -1;
  foreach (actions[i])
  if (actions[i].due <= cycle &&
      (best[actions[i].kind] < 0 || actions[i].due < actions[best[actions[i].kind]].due))
    best[actions[i].kind] = i;

  for (int k = 0; k < NUM_ACTS; k++) begin
    action_t item;
    if (best[k] < 0) continue;
    item = actions[best[k]];
    doomed.push_back(best[k]);
    case (item.kind)
      ACT_DECISION: begin
        scene_cut_valid = 1'b1;
        scene_cut_ctx   = CTX_W'(runs[item.frame].ctx);
        scene_cut       = runs[item.frame].plan.cut;
        schedule(cycle + urange(knobs.filter_min, knobs.filter_max
                 ) + runs[item.frame].plan.filter_hold, ACT_FILTERED, item.frame);
      end
      ACT_FILTERED: begin
        frame_filtered     = 1'b1;
        frame_filtered_ctx = CTX_W'(runs[item.frame].ctx);
        schedule(cycle + urange(knobs.emit_min, knobs.emit_max) + runs[item.frame].plan.emit_hold,
                 ACT_EMITTED, item.frame);
      end
      ACT_EMITTED: begin
        frame_emitted     = 1'b1;
        frame_emitted_ctx = CTX_W'(runs[item.frame].ctx);
        runs.delete(item.frame);
      end
      ACT_RELEASE: lines_used -= item.lines;
      ACT_RD_DONE: begin
        rd_done      = 1'b1;
        rd_done_slot = SLOT_W'(item.slot);
      end
      // the error names the frame that made the read, whose context may be gone
      ACT_RD_ERR: begin
        rd_err_valid     = 1'b1;
        rd_err           = '0;
        rd_err.ctx       = CTX_W'(item.ctx);
        rd_err.frame     = FRAME_W'(item.frame);
        rd_err.requester = 3'(item.requester);
        rd_err.slot      = SLOT_W'(item.slot);
        rd_err.resp      = item.resp;
      end
      default:     ;
    endcase
  end
  doomed.rsort();
  foreach (doomed[i]) actions.delete(doomed[i]);
endfunction

// =============================================================================
// DMA
// =============================================================================

function automatic void drive_writes();
  int ready[$];
  int requester;
  ack_item_t item;
  for (int q = 0; q < NUM_WR; q++)
  if (ack_queue[q].size() > 0 && ack_queue[q][0].due <= cycle) ready.push_back(q);
  if (ready.size() == 0) return;
  requester        = ready[urange(0, ready.size()-1)];
  item             = ack_queue[requester].pop_front();
  wr_ack_valid     = 1'b1;
  wr_ack           = '0;
  wr_ack.requester = 2'(requester);
  wr_ack.slot      = SLOT_W'(item.slot);
  wr_ack.ctx       = CTX_W'(item.ctx);
  wr_ack.row       = BY_W'(item.row);
  wr_ack.row_last  = item.row_last;
  wr_ack.error     = item.error;
  wr_ack.resp      = item.resp;
endfunction

// Reads run only while a frame still has blocks to schedule. A long read may
// outlive its frame's last filtered block, which is what keeps its slot held.
function automatic void drive_reads();
  int readers[$];
  int frame;
  int requester;
  int slot;
  int latency;
  bit long_read;
  int open_reads;
  open_reads = 0;
  foreach (actions[i]) if (actions[i].kind == ACT_RD_DONE) open_reads++;
  if (open_reads >= knobs.read_limit) return;
  foreach (runs[f]) if (!runs[f].last_desc && runs[f].num_refs > 0) readers.push_back(f);
  if (readers.size() == 0) return;
  frame     = readers[urange(0, readers.size()-1)];
  long_read = runs[frame].long_reads > 0 && chance(5);
  if (!long_read && !chance(knobs.read_pct)) return;

  requester = urange(0, runs[frame].num_refs + 1);
  if (requester >= runs[frame].num_refs) requester = requester - runs[frame].num_refs + RD_DEC;
  // a distance the list skips is never read
  if (requester < NUM_REFS && !runs[frame].ref_used[requester]) return;
  if (requester >= NUM_REFS && !runs[frame].ref_used[0]) return;
  slot = requester < NUM_REFS ? runs[frame].ref_slot[requester] : runs[frame].ref_slot[0];
  if (long_read) begin
    latency = knobs.long_read_len;
    runs[frame].long_reads--;
  end else if (chance(knobs.long_read_pct)) latency = knobs.long_read_len;
  else latency = urange(knobs.read_min, knobs.read_max);

  rd_issue      = 1'b1;
  rd_issue_slot = SLOT_W'(slot);
  schedule(cycle + latency, ACT_RD_DONE, frame, 0, slot, requester);
  if (latency < knobs.long_read_len && chance(knobs.read_err_pct))
    schedule(cycle + urange(1, latency), ACT_RD_ERR, frame, 0, slot, requester, chance(50
             ) ? RESP_SLVERR : RESP_DECERR, runs[frame].ctx);
  // a long read that fails reports at its last beat, often after its frame has left
  if (latency == knobs.long_read_len && chance(knobs.late_err_pct))
    schedule(cycle + latency, ACT_RD_ERR, frame, 0, slot, requester, chance(50
             ) ? RESP_SLVERR : RESP_DECERR, runs[frame].ctx);
endfunction

function automatic void drive_desc_ready();
  if (stall_left > 0) begin
    stall_left--;
    desc_ready = 1'b0;
  end else if (chance(knobs.desc_stall_pct)) begin
    stall_left = urange(knobs.desc_stall_min, knobs.desc_stall_max);
    desc_ready = 1'b0;
  end else desc_ready = chance(knobs.desc_ready_pct);
endfunction

function automatic bit all_idle();
  for (int q = 0; q < NUM_WR; q++) if (ack_queue[q].size() > 0) return 1'b0;
  return plans.size() == 0 && in_state == IN_IDLE && runs.size() == 0 && actions.size() == 0 &&
      bsum_queue.size() == 0 && open_rows.size() == 0;
endfunction

always @(negedge clk) begin
  clear_pulses();
  if (reset_left > 0) begin
    reset_left--;
    if (reset_left == 0) rst_n = 1'b1;
  end else if (started && !finished) begin
    if (reset_due >= 0 && cycle >= reset_due) begin_reset();
    else begin
      drive_regs();
      drive_input();
      drive_bsum();
      drive_pipeline();
      drive_writes();
      drive_reads();
      drive_desc_ready();
      if (all_idle()) idle_cycles++;
      else idle_cycles = 0;
      if (idle_cycles > 40) finished = 1'b1;
    end
  end
end
