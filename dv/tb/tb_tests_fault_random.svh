// =============================================================================
// tb_tests_fault_random.svh : random memory faults, stalls and resets
// =============================================================================

// ===========================================================================
// Run state
// ===========================================================================

typedef struct {
  bit              is_write;
  longint unsigned low;
  longint unsigned high;
  logic [1:0]      resp;
} fault_range_t;

typedef struct {
  int unsigned number;
  int unsigned word;
  logic [31:0] value;
} fault_stats_seen_t;

typedef struct {
  logic [31:0]     value;
  longint unsigned cycle;
} fault_record_t;

// A failed burst as the record register would hold it. For a read, first is
// the first failing beat and last the last beat of the burst.
typedef struct {
  logic [31:0]     value;
  bit   [3:0]      resps;
  longint unsigned first;
  longint unsigned last;
  bit              done;
} fault_failure_t;

typedef struct {
  logic [31:0]     value;
  int              frame;
  longint unsigned addr;
  int unsigned     len;
  int              failure;
} fault_burst_t;

// An event must have reached STATUS this many cycles after the port event
// that bounds it.
localparam int FAULT_SLACK = 8;

// A record may trail its burst by this many cycles. This is tighter than the
// 64-cycle bound of the specification and is listed as a testbench limit.
int unsigned       fault_record_slack = 16;

fault_range_t      fault_ranges     [$];
bit                fault_have_range [2];

// frames of the present reset epoch, by frame number
vtnr_model_frame   fault_frames     [int unsigned];
longint unsigned   fault_sof        [int unsigned];
longint unsigned   fault_out_start  [int unsigned];
longint unsigned   fault_done       [int unsigned];
int unsigned       fault_sof_count  = 0;
int unsigned       fault_out_count  = 0;
int unsigned       fault_kept_index = 0;

// cycle of the last W1C of each STATUS bit, or of the reset release
longint unsigned   fault_cleared    [7];

fault_stats_seen_t fault_stats_open [$];
fault_record_t     fault_read_seen [$];
fault_record_t     fault_write_seen[$];

// memory port watch: bursts by ID, failed bursts by direction, and the
// frame number and failure of every beat answered, by beat address
bit                fault_watch      = 1'b0;
longint unsigned   fault_slot_low   [NUM_SLOTS];
longint unsigned   fault_slot_high  [NUM_SLOTS];
int                fault_slot_frame [NUM_SLOTS];
fault_burst_t      fault_reads_open [16][$];
fault_burst_t      fault_writes_open[16][$];
fault_failure_t    fault_failures   [2][$];
int unsigned       fault_beat_frame [longint unsigned];
vtnr_model_frame   fault_failed_open[$];

bit                fault_hold       = 1'b0;
bit                fault_busy       = 1'b0;
bit                fault_stop       = 1'b0;
int unsigned       fault_poke_gap   = 400;
int unsigned       fault_gap_every  = 3000;
int unsigned       fault_gap_max    = 4000;
int unsigned       fault_ar_percent = 100;
int unsigned       fault_aw_percent = 100;
int unsigned       fault_w_percent  = 100;
int unsigned       fault_r_gap      = 0;
int unsigned       fault_b_gap      = 0;

// counts for the closing summary
int unsigned       fault_status_reads   = 0;
int unsigned       fault_irq_checks     = 0;
int unsigned       fault_clears         = 0;
int unsigned       fault_stats_words    = 0;
int unsigned       fault_stats_frames   [int unsigned];
int unsigned       fault_stats_split    = 0;
int unsigned       fault_stats_dropped  = 0;
int unsigned       fault_records_read   = 0;
int unsigned       fault_resets         = 0;
int unsigned       fault_gaps           = 0;
int unsigned       fault_quiet_checks   = 0;
int unsigned       fault_exact_records  = 0;
int unsigned       fault_exact_several  = 0;
int unsigned       fault_exact_open     = 0;
int unsigned       fault_sticky_checks  = 0;
int unsigned       fault_reset_slots    = 0;
int unsigned       fault_reset_open     = 0;
int unsigned       fault_reset_busy     = 0;
int unsigned       fault_failed_slots   = 0;
int unsigned       fault_beats_skipped  = 0;

// ===========================================================================
// Error ranges
// ===========================================================================

function automatic void fault_add_range(bit is_write, longint unsigned low,
                                        longint unsigned high, logic [1:0] resp, string what);
  fault_range_t range;
  range.is_write = is_write;
  range.low      = low;
  range.high     = high;
  range.resp     = resp;
  fault_ranges.push_back(range);
  fault_have_range[is_write] = 1'b1;
  u_mem.add_error_range(is_write, low, high, resp);
  if (is_write) model.add_write_error(low, high, int'(resp));
  else model.add_read_error(low, high, int'(resp));
  vtnr_tb_log::info($sformatf("%s of %s [0x%010h, 0x%010h) answer %0d",
                              is_write ? "writes" : "reads", what, low, high, resp));
endfunction

// Narrow ranges fail one beat or 16 strip lines of the frame region, one
// beat of a decimated line or one beat of field entries. Wide ranges fail a
// whole strip, every strip from a random line down, or the whole slot.
function automatic void fault_random_ranges(vtnr_tb_cfg set, int unsigned reads,
                                            int unsigned writes, int unsigned wide);
  vtnr_tb_geom geom = new(set.width, set.height, set.block16);

  for (int unsigned i = 0; i < reads + writes + wide; i++) begin
    bit                    is_write = (i < reads) ? 1'b0 : (i < reads + writes) ? 1'b1 :
        1'($urandom_range(0, 1));
    int                    slot = $urandom_range(0, NUM_SLOTS - 1);
    longint unsigned       base = set.slot_base[slot];
    longint unsigned       dec_base = base + longint'(geom.frame_pages) * 4096;
    longint unsigned       field_base = dec_base + longint'(geom.dec_pages) * 4096;
    logic            [1:0] resp = $urandom_range(0, 1) ? 2'b11 : 2'b10;
    longint unsigned       low;
    longint unsigned       high;
    string                 what = $sformatf("slot %0d", slot);

    if (i < reads + writes) begin
      case ($urandom_range(0, 3))
        0: begin
          low  = base + (longint'($urandom_range(0, geom.strips - 1)) * geom.height_pad +
                         $urandom_range(0, geom.height_pad - 1)) * 32;
          high = low + 32;
          fault_add_range(is_write, low, high, resp, {what, " strip line"});
        end
        1: begin
          strip_range(set, slot, $urandom_range(0, geom.strips - 1),
                      $urandom_range(0, geom.height_pad - 16), low, high);
          fault_add_range(is_write, low, high, resp, {what, " 16 strip lines"});
        end
        2: begin
          low  = dec_base + longint'($urandom_range(0, geom.dec_height - 1)) * geom.dec_stride * 32;
          high = low + 32;
          fault_add_range(is_write, low, high, resp, {what, " decimated beat"});
        end
        default: begin
          low  = field_base + longint'($urandom_range(0, geom.blocks_x * geom.blocks_y - 1)) * 16;
          low  = low & ~longint'(31);
          high = low + 32;
          fault_add_range(is_write, low, high, resp, {what, " field beat"});
        end
      endcase
      continue;
    end

    case ($urandom_range(0, 2))
      0: begin
        int unsigned strip = $urandom_range(0, geom.strips - 1);
        low  = base + longint'(strip) * geom.height_pad * 32;
        high = low + longint'(geom.height_pad) * 32;
        fault_add_range(is_write, low, high, resp, $sformatf("%s strip %0d", what, strip));
      end
      1: begin
        int unsigned line = $urandom_range(0, geom.height_pad - 1);
        for (int unsigned strip = 0; strip < geom.strips; strip++) begin
          low  = base + (longint'(strip) * geom.height_pad + line) * 32;
          high = base + longint'(strip + 1) * geom.height_pad * 32;
          fault_add_range(is_write, low, high, resp,
                          $sformatf("%s strip %0d from line %0d", what, strip, line));
        end
      end
      default: begin
        low  = base;
        high = base + longint'(geom.slot_pages) * 4096;
        fault_add_range(is_write, low, high, resp, {what, " whole"});
      end
    endcase
  end
endfunction

// A response in a record is possible when a range of that direction and
// response meets the slot at the frame's size.
function automatic bit fault_resp_possible(bit is_write, vtnr_model_cfg set, int unsigned slot,
                                           logic [1:0] resp);
  vtnr_tb_geom     geom = new(set.width, set.height, set.block16);
  longint unsigned low = set.slot_base[slot];
  longint unsigned high = low + longint'(geom.slot_pages) * 4096;
  foreach (fault_ranges[i])
  if (fault_ranges[i].is_write == is_write && fault_ranges[i].resp == resp &&
        fault_ranges[i].low < high && low < fault_ranges[i].high)
    return 1'b1;
  return 1'b0;
endfunction

// ===========================================================================
// Memory port watch
// ===========================================================================

function automatic void fault_map_slots(vtnr_tb_cfg set);
  vtnr_tb_geom geom = new(set.width, set.height, set.block16);
  for (int slot = 0; slot < NUM_SLOTS; slot++) begin
    fault_slot_low[slot]  = set.slot_base[slot];
    fault_slot_high[slot] = set.slot_base[slot] + longint'(geom.slot_pages) * 4096;
  end
endfunction

function automatic int fault_slot_of(longint unsigned addr);
  for (int slot = 0; slot < NUM_SLOTS; slot++)
  if (addr >= fault_slot_low[slot] && addr < fault_slot_high[slot]) return slot;
  return -1;
endfunction

// The slot of a burst holds the newest frame begun in it, because a slot
// is not given to a new frame while it is read or written. A read by ID k
// of 0 to 3 is for reference index k, and the bands are for index 0.
function automatic void fault_take_address(bit is_write, logic [3:0] id, logic [39:0] addr,
                                           logic [7:0] len);
  fault_burst_t burst;
  int           slot = fault_slot_of(longint'(addr));
  int unsigned  index = (!is_write && id < 4) ? id : 0;

  burst.addr    = longint'(addr);
  burst.len     = len;
  burst.failure = -1;
  burst.frame   = -1;
  burst.value   = 32'hFFFF_FFFF;
  if (slot >= 0 && fault_slot_frame[slot] >= 0) begin
    burst.frame = fault_slot_frame[slot];
    burst.value = {9'h0, 3'(slot), 2'b00, 2'(index), 16'(burst.frame + (is_write ? 0 : index + 1))};
  end
  if (is_write) fault_writes_open[id].push_back(burst);
  else fault_reads_open[id].push_back(burst);
endfunction

function automatic void fault_take_read_beat(logic [3:0] id, logic [1:0] resp, logic last);
  int failure;
  if (fault_reads_open[id].size() == 0) return;
  failure = fault_reads_open[id][0].failure;
  if (resp[1] && failure < 0) begin
    fault_failure_t record;
    record.value = fault_reads_open[id][0].value & ~32'h000C_0000 | {12'h0, resp, 18'h0};
    record.resps = 4'b0001 << resp;
    record.first = s_if.cycle;
    record.last  = s_if.cycle;
    record.done  = 1'b0;
    failure      = fault_failures[0].size();
    fault_failures[0].push_back(record);
    fault_reads_open[id][0].failure = failure;
  end else if (resp[1]) begin
    fault_failures[0][failure].resps[resp] = 1'b1;
  end
  if (last !== 1'b1) return;
  if (failure >= 0) begin
    fault_failures[0][failure].last = s_if.cycle;
    fault_failures[0][failure].done = 1'b1;
  end
  void'(fault_reads_open[id].pop_front());
endfunction

// Every beat of an answered write is marked with its frame, and as failed
// when the burst failed.
function automatic void fault_take_response(logic [3:0] id, logic [1:0] resp);
  fault_burst_t burst;
  if (fault_writes_open[id].size() == 0) return;
  burst = fault_writes_open[id].pop_front();
  if (burst.frame >= 0) begin
    for (int unsigned i = 0; i <= burst.len; i++) begin
      longint unsigned beat = (burst.addr >> 5) + i;
      int unsigned     mark = 2 * burst.frame + resp[1];
      if (fault_beat_frame.exists(beat) && fault_beat_frame[beat] == 2 * burst.frame + 1) continue;
      fault_beat_frame[beat] = mark;
    end
  end
  if (resp[1]) begin
    fault_failure_t record;
    record.value = burst.value & ~32'h000C_0000 | {12'h0, resp, 18'h0};
    record.resps = 4'b0001 << resp;
    record.first = s_if.cycle;
    record.last  = s_if.cycle;
    record.done  = 1'b1;
    fault_failures[1].push_back(record);
  end
endfunction

always @(posedge clk) begin
  if (fault_watch && rst_n === 1'b1) begin
    if (arvalid === 1'b1 && arready === 1'b1) fault_take_address(1'b0, arid, araddr, arlen);
    if (awvalid === 1'b1 && awready === 1'b1) fault_take_address(1'b1, awid, awaddr, awlen);
    if (rvalid === 1'b1 && rready === 1'b1) fault_take_read_beat(rid, rresp, rlast);
    if (bvalid === 1'b1 && bready === 1'b1) fault_take_response(bid, bresp);
  end
end

// ===========================================================================
// Memory and stream timing
// ===========================================================================

function automatic void fault_memory();
  fault_ar_percent = $urandom_range(0, 2) == 0 ? 100 : $urandom_range(30, 100);
  fault_aw_percent = $urandom_range(0, 2) == 0 ? 100 : $urandom_range(30, 100);
  fault_w_percent  = $urandom_range(0, 2) == 0 ? 100 : $urandom_range(30, 100);
  fault_r_gap      = $urandom_range(0, 40);
  fault_b_gap      = $urandom_range(0, 40);
  u_mem.set_read_latency($urandom_range(10, 250));
  u_mem.set_ready_percent(fault_ar_percent, fault_aw_percent, fault_w_percent);
  u_mem.set_resp_gap_percent(fault_r_gap, fault_b_gap);
  u_mem.set_reorder($urandom_range(0, 3) != 0);
  u_mem.set_read_errors_per_beat($urandom_range(0, 1));
  u_mem.write_mode = $urandom_range(0, 3);
  vtnr_tb_log::info($sformatf(
                    "memory: latency %0d, AR %0d%%, AW %0d%%, W %0d%%, R gaps %0d%%, B gaps %0d%%, reorder %0b, errors per beat %0b, write mode %0d",
                    u_mem.read_latency,
                    fault_ar_percent,
                    fault_aw_percent,
                    fault_w_percent,
                    fault_r_gap,
                    fault_b_gap,
                    u_mem.reorder,
                    u_mem.beat_errors,
                    u_mem.write_mode
                    ));
endfunction

// Holds one channel of the memory or one video port for a long stretch.
task automatic fault_gap_loop();
  while (!fault_stop) begin
    int unsigned length;
    int          channel;

    repeat ($urandom_range(fault_gap_every / 2, fault_gap_every)) @(posedge clk);
    if (fault_stop || fault_gap_max == 0) break;
    length  = $urandom_range(fault_gap_max / 8, fault_gap_max);
    channel = $urandom_range(0, 6);
    fault_gaps++;
    case (channel)
      0: u_mem.ar_ready_percent = 0;
      1: u_mem.aw_ready_percent = 0;
      2: u_mem.w_ready_percent = 0;
      3: u_mem.r_gap_percent = 100;
      4: u_mem.b_gap_percent = 100;
      5: sink.hold = 1'b1;
      default: source.paused = 1'b1;
    endcase
    vtnr_tb_log::debug($sformatf("gap on channel %0d for %0d cycles", channel, length));
    repeat (length) @(posedge clk);
    u_mem.set_ready_percent(fault_ar_percent, fault_aw_percent, fault_w_percent);
    u_mem.set_resp_gap_percent(fault_r_gap, fault_b_gap);
    sink.hold     = 1'b0;
    source.paused = 1'b0;
  end
endtask

// ===========================================================================
// Frame timeline
// ===========================================================================

function automatic void fault_new_epoch();
  fault_frames.delete();
  fault_sof.delete();
  fault_out_start.delete();
  fault_done.delete();
  fault_sof_count = 0;
  fault_out_count = 0;
  fault_stats_open.delete();
  fault_read_seen.delete();
  fault_write_seen.delete();
  foreach (fault_cleared[b]) fault_cleared[b] = s_if.cycle;
  foreach (fault_slot_frame[slot]) fault_slot_frame[slot] = -1;
  foreach (fault_reads_open[id]) fault_reads_open[id].delete();
  foreach (fault_writes_open[id]) fault_writes_open[id].delete();
  foreach (fault_failures[dir]) fault_failures[dir].delete();
  fault_beat_frame.delete();
  fault_failed_open.delete();
endfunction

function automatic void fault_add_frame(vtnr_model_frame frame);
  if (fault_frames.exists(frame.frame_num)) return;
  fault_frames[frame.frame_num] = frame;
  if (frame.write_failed || frame.events[EV_WRITE_ERR]) fault_failed_open.push_back(frame);
endfunction

// Start of frame, first output pixel and last output pixel of every frame,
// and every model frame as soon as the model has closed it.
task automatic fault_track_loop();
  forever begin
    @(posedge clk);
    while (fault_sof_count < monitor.frames_begun) begin
      fault_sof[fault_sof_count] = s_if.cycle;
      fault_slot_frame[fault_sof_count%NUM_SLOTS] = fault_sof_count;
      fault_slot_reused(fault_sof_count);
      fault_sof_count++;
    end
    while (fault_out_count < sink.frames_started) begin
      fault_out_start[fault_out_count] = s_if.cycle;
      fault_out_count++;
    end
    foreach (scoreboard.expected[i]) fault_add_frame(scoreboard.expected[i]);
    while (fault_kept_index < scoreboard.kept.size()) begin
      vtnr_model_frame frame = scoreboard.kept[fault_kept_index];
      fault_kept_index++;
      fault_add_frame(frame);
      fault_done[frame.frame_num] = s_if.cycle;
    end
  end
endtask

// ===========================================================================
// Slot content
// ===========================================================================

// Beats a frame writes in its slot. Lines below the last block row are not
// written, and the field ends in a half beat when the entry count is odd.
function automatic void fault_slot_beats(vtnr_model_frame frame, output longint unsigned beats[$]);
  vtnr_tb_geom     geom = new(frame.cfg.width, frame.cfg.height, frame.cfg.block16);
  longint unsigned base = frame.cfg.slot_base[frame.slot] >> 5;
  longint unsigned dec_base = base + longint'(geom.frame_pages) * 128;
  longint unsigned field_base = dec_base + longint'(geom.dec_pages) * 128;

  beats.delete();
  for (int unsigned strip = 0; strip < geom.strips; strip++)
  for (int unsigned y = 0; y < geom.blocks_y * geom.block; y++)
  beats.push_back(base + longint'(strip) * geom.height_pad + y);
  for (int unsigned beat = 0; beat < geom.dec_height * geom.dec_stride; beat++)
  beats.push_back(dec_base + beat);
  for (int unsigned beat = 0; beat < (geom.blocks_x * geom.blocks_y + 1) / 2; beat++)
  beats.push_back(field_base + beat);
endfunction

function automatic bit fault_beat_failed(longint unsigned addr);
  longint unsigned beat = addr >> 5;
  return fault_beat_frame.exists(beat) && fault_beat_frame[beat][0];
endfunction

// Compares the frame, decimated and field regions of a frame's slot with
// the model, once every beat of them has been answered. The data of a failed
// write burst is undefined (section 9.2), so its beats are skipped and the
// rest of the slot is compared. Returns 0 when a beat is still unanswered.
function automatic bit fault_check_slot(vtnr_model_frame frame, string when);
  vtnr_model_cfg   set = frame.cfg;
  vtnr_tb_geom     geom = new(set.width, set.height, set.block16);
  longint unsigned base = set.slot_base[frame.slot];
  longint unsigned dec_base = base + longint'(geom.frame_pages) * 4096;
  longint unsigned field_base = dec_base + longint'(geom.dec_pages) * 4096;
  longint unsigned beats[$];
  int unsigned     missing = 0;
  int unsigned     failed = 0;
  int unsigned     wrong;
  string           first;
  string           where = $sformatf(
      "%s, config %s, frame %0d, slot %0d at 0x%010h",
      when,
      vtnr_tb_cfg::describe_model(
          set
      ),
      frame.frame_num,
      frame.slot,
      base
  );

  fault_slot_beats(frame, beats);
  foreach (beats[i]) begin
    if (!fault_beat_frame.exists(beats[i]) || fault_beat_frame[beats[i]] / 2 != frame.frame_num)
      missing++;
    else if (fault_beat_frame[beats[i]][0]) failed++;
  end
  if (missing > 0) return 1'b0;
  if ((failed > 0) != frame.write_failed)
    vtnr_tb_log::error($sformatf(
                       "%s: %0d beats of the slot answered a failed write, the model has write_failed %0b",
                       where,
                       failed,
                       frame.write_failed
                       ));
  fault_beats_skipped += failed;

  // frame region, padded to the last block row
  wrong = 0;
  for (int unsigned y = 0; y < geom.blocks_y * geom.block; y++) begin
    for (int unsigned strip = 0; strip < geom.strips; strip++) begin
      longint unsigned                  addr = base + (longint'(strip) * geom.height_pad + y) * 32;
      logic            [AXI_DATA_W-1:0] word = u_mem.read_word(addr);
      if (fault_beat_failed(addr)) continue;
      for (int unsigned i = 0; i < 16; i++) begin
        int unsigned      x = strip * 16 + i;
        int unsigned      src_x = (x < set.width) ? x : set.width - 1;
        int unsigned      src_y = (y < set.height) ? y : set.height - 1;
        shortint unsigned want = frame.stored_pix[src_y*set.width+src_x];
        if (word[i*16+:16] !== want) begin
          if (wrong == 0)
            first = $sformatf(
                "x=%0d y=%0d at 0x%010h expected 0x%04h got 0x%04h",
                x,
                y,
                addr + i * 2,
                want,
                word[i*16+:16]
            );
          wrong++;
        end
      end
    end
  end
  if (wrong > 0)
    vtnr_tb_log::error(
        $sformatf("stored frame region: %s, first wrong pixel %s, %0d wrong", where, first, wrong));

  // decimated region
  wrong = 0;
  for (int unsigned yd = 0; yd < geom.dec_height; yd++) begin
    for (int unsigned xd = 0; xd < geom.dec_stride * 16; xd++) begin
      longint unsigned  addr = dec_base + (longint'(yd) * geom.dec_stride) * 32 + xd * 2;
      shortint unsigned want = (xd < geom.dec_width) ? frame.dec[yd*geom.dec_width+xd] : 16'h0;
      shortint unsigned got = mem_pixel(addr);
      if (fault_beat_failed(addr)) continue;
      if (got !== want) begin
        if (wrong == 0)
          first = $sformatf(
              "xd=%0d yd=%0d at 0x%010h expected 0x%04h got 0x%04h", xd, yd, addr, want, got
          );
        wrong++;
      end
    end
  end
  if (wrong > 0)
    vtnr_tb_log::error(
        $sformatf("decimated region: %s, first wrong sample %s, %0d wrong", where, first, wrong));

  // field entries, vectors only where their flag is set
  wrong = 0;
  for (int unsigned index = 0; index < geom.blocks_x * geom.blocks_y; index++) begin
    longint unsigned       addr = field_base + longint'(index) * 16;
    logic            [7:0] want                                     [16];
    bit              [3:0] defined = frame.vectors_to_compare(index);
    if (fault_beat_failed(addr)) continue;
    foreach (want[b]) want[b] = 8'h0;
    for (int k = 0; k < 4; k++) begin
      want[2*k]   = frame.field_vx[index][k];
      want[2*k+1] = frame.field_vy[index][k];
    end
    want[8] = {4'h0, frame.field_valid[index]};
    for (int b = 0; b < 16; b++) begin
      logic [7:0] got = mem_byte(addr + b);
      if (b < 8 && !defined[b/2]) continue;
      if (got !== want[b]) begin
        if (wrong == 0)
          first = $sformatf(
              "block bx=%0d by=%0d byte %0d at 0x%010h expected 0x%02h got 0x%02h",
              index % geom.blocks_x,
              index / geom.blocks_x,
              b,
              addr + b,
              want[b],
              got
          );
        wrong++;
      end
    end
  end
  if (wrong > 0)
    vtnr_tb_log::error(
        $sformatf("field region: %s, first wrong entry %s, %0d bytes wrong", where, first, wrong));
  vtnr_tb_log::debug($sformatf("%s: slot compared, %0d failed beats skipped", where, failed));
  return 1'b1;
endfunction

// A frame with a failed write is left out of the common slot check, so it
// is compared here when its slot is given to frame `number`.
function automatic void fault_slot_reused(int unsigned number);
  for (int i = fault_failed_open.size() - 1; i >= 0; i--) begin
    vtnr_model_frame frame = fault_failed_open[i];
    if (frame.slot != number % NUM_SLOTS || frame.frame_num >= number) continue;
    if (fault_check_slot(frame, $sformatf("slot given to frame %0d", number)))
      fault_failed_slots++;
    else
      vtnr_tb_log::error($sformatf(
                         "frame %0d began with writes of frame %0d to slot %0d unanswered",
                         number,
                         frame.frame_num,
                         frame.slot
                         ));
    fault_failed_open.delete(i);
  end
endfunction

function automatic void fault_check_failed_left(string when);
  foreach (fault_failed_open[i]) begin
    if (fault_check_slot(fault_failed_open[i], when)) fault_failed_slots++;
    else
      vtnr_tb_log::error($sformatf(
                         "%s: writes of frame %0d to slot %0d unanswered with the block quiet",
                         when,
                         fault_failed_open[i].frame_num,
                         fault_failed_open[i].slot
                         ));
  end
  fault_failed_open.delete();
endfunction

// Every frame closed by the model whose slot was not given to a later frame
// and whose writes were all answered before the reset. The block holds its
// ports idle after the reset until a commit, so the slots are read then.
function automatic void fault_check_reset(vtnr_model_frame pending[$]);
  foreach (pending[i]) begin
    vtnr_model_frame frame = pending[i];
    if (frame.frame_num + NUM_SLOTS < fault_sof_count) continue;
    if (fault_check_slot(frame, "at a reset")) begin
      fault_reset_slots++;
      if (frame.write_failed) fault_failed_slots++;
    end else begin
      fault_reset_open++;
      vtnr_tb_log::info($sformatf(
                        "slot %0d of frame %0d not compared, its writes were in flight at the reset",
                        frame.slot,
                        frame.frame_num
                        ));
    end
  end
endfunction

// ===========================================================================
// STATUS and interrupt
// ===========================================================================

// Bits that must be set at cycle `at`: an event bounded by a port event
// after the last clear of its bit. FRAME_DONE follows the last output pixel,
// STATS_READY precedes the first output pixel of the next frame, a read
// error used by the frame precedes its last output pixel, the cut of frame t
// precedes the start of frame t+2, and every write of frame t is answered
// before frame t+6 takes its slot.
function automatic bit [6:0] fault_required(longint unsigned at);
  bit [6:0] required = '0;
  foreach (fault_sof[n]) begin
    vtnr_model_frame frame = fault_frames.exists(n) ? fault_frames[n] : null;
    bit              done = fault_done.exists(n) && fault_done[n] + FAULT_SLACK < at;
    if (done && fault_done[n] > fault_cleared[EV_FRAME_DONE] + 1)
      required[EV_FRAME_DONE] = 1'b1;
    if (fault_sof[n] > fault_cleared[EV_STATS_READY] && fault_out_start.exists(n + 1) &&
          fault_out_start[n+1] + FAULT_SLACK < at)
      required[EV_STATS_READY] = 1'b1;
    if (frame == null) continue;
    if (frame.events[EV_READ_ERR] && done && fault_sof[n] > fault_cleared[EV_READ_ERR])
      required[EV_READ_ERR] = 1'b1;
    if (frame.events[EV_SCENE_CUT] && fault_sof[n] > fault_cleared[EV_SCENE_CUT] &&
          fault_sof.exists(n + 2) && fault_sof[n+2] + FAULT_SLACK < at)
      required[EV_SCENE_CUT] = 1'b1;
    if (frame.events[EV_WRITE_ERR] && fault_sof[n] > fault_cleared[EV_WRITE_ERR] &&
          fault_sof.exists(n + 6) && fault_sof[n+6] + FAULT_SLACK < at)
      required[EV_WRITE_ERR] = 1'b1;
  end
  return required;
endfunction

function automatic void fault_status_rules(logic [31:0] status, longint unsigned at, string when);
  bit [6:0] required = fault_required(at);
  fault_status_reads++;
  fault_status_sticky(status, at, when);
  if (status[31:7] != 0)
    vtnr_tb_log::error($sformatf("%s: STATUS 0x%08h has bits above 6 set", when, status));
  if ((status[6:0] & required) != required)
    vtnr_tb_log::error($sformatf(
                       "%s: STATUS 0x%02h at cycle %0d lacks 0x%02h, events since their last clear",
                       when,
                       status[6:0],
                       at,
                       required & ~status[6:0]
                       ));
  if (status[EV_LENGTH_ERR] || status[EV_CONFIG_ERR])
    vtnr_tb_log::error($sformatf(
                       "%s: STATUS 0x%02h sets LENGTH_ERR or CONFIG_ERR, no frame is malformed and no commit is refused",
                       when,
                       status[6:0]
                       ));
  if (status[EV_READ_ERR] && !fault_have_range[0])
    vtnr_tb_log::error($sformatf("%s: READ_ERR set, but no read range fails", when));
  if (status[EV_WRITE_ERR] && !fault_have_range[1])
    vtnr_tb_log::error($sformatf("%s: WRITE_ERR set, but no write range fails", when));
endfunction

// With the block quiet, every bit must match the events of the frames begun
// since its last clear, and frames before it may only add their late events.
function automatic void fault_status_quiet(logic [31:0] status, string when);
  bit [6:0] required = fault_required(s_if.cycle + 2 * FAULT_SLACK);
  bit [6:0] allowed = required;
  foreach (fault_frames[n]) begin
    vtnr_model_frame frame = fault_frames[n];
    bit        [6:0] may = frame.events | frame.events_optional;
    if (!fault_sof.exists(n)) continue;
    for (int b = 0; b < 7; b++) begin
      bit late = fault_sof[n] > fault_cleared[b];
      case (b)
        EV_FRAME_DONE: late |= !fault_done.exists(n) || fault_done[n] + FAULT_SLACK >= fault_cleared[b];
        EV_STATS_READY:
        late |= !fault_out_start.exists(n + 1) ||
            fault_out_start[n+1] + FAULT_SLACK >= fault_cleared[b];
        EV_SCENE_CUT:
        late |= !fault_sof.exists(n + 2) || fault_sof[n+2] + FAULT_SLACK >= fault_cleared[b];
        EV_READ_ERR, EV_WRITE_ERR: late = 1'b1;
        default: ;
      endcase
      if (late && may[b]) allowed[b] = 1'b1;
      if (fault_sof[n] > fault_cleared[b] && frame.events[b]) required[b] = 1'b1;
    end
  end
  fault_status_rules(status, s_if.cycle, when);
  if ((status[6:0] & required) != required || (status[6:0] & ~allowed) != 0)
    vtnr_tb_log::error($sformatf(
                       "%s: quiet STATUS 0x%02h, expected 0x%02h, allowed 0x%02h",
                       when,
                       status[6:0],
                       required,
                       allowed
                       ));
endfunction

// STATUS is read twice around a few samples of the interrupt. Bits only rise
// between clears, so equal reads mean STATUS held still between them.
task automatic fault_status_irq();
  logic [31:0] first;
  logic [31:0] second;
  logic        samples[4];
  logic [ 6:0] enables;

  apb.read(REG_STATUS, first);
  fault_status_rules(first, s_if.cycle, "STATUS in traffic");
  enables = monitor.irq_enable[6:0];
  repeat (2) @(posedge clk);
  foreach (samples[i]) begin
    @(posedge clk);
    samples[i] = irq;
  end
  apb.read(REG_STATUS, second);
  fault_status_rules(second, s_if.cycle, "STATUS in traffic");
  if ((first & ~second) != 0)
    vtnr_tb_log::error($sformatf(
                       "STATUS 0x%02h then 0x%02h with no clear between", first[6:0], second[6:0]));
  if (first != second || rst_n !== 1'b1) return;
  fault_irq_checks++;
  foreach (samples[i])
  if (samples[i] !== |(first[6:0] & enables))
    vtnr_tb_log::error($sformatf(
                       "interrupt %0b while STATUS held 0x%02h with IRQ_ENABLE 0x%02h",
                       samples[i],
                       first[6:0],
                       enables
                       ));
endtask

task automatic fault_clear_status();
  logic [31:0] mask = $urandom_range(0, 1) ? 32'h7F : 32'($urandom_range(1, 127));
  apb.write(REG_STATUS, mask);
  for (int b = 0; b < 7; b++) if (mask[b]) fault_cleared[b] = s_if.cycle;
  fault_clears++;
endtask

// ===========================================================================
// Error records
// ===========================================================================

// A record names a frame begun, a reference it has and that reference's
// slot, and a response that a failing range in that slot gives. Records
// are checked in full once the frame is known to the model.
function automatic void fault_record_rules(bit is_write, fault_record_t record, int resolve,
                                           string when);
  logic        [31:0] value = record.value;
  int unsigned        number = value[15:0];
  int unsigned        index = value[17:16];
  logic        [ 1:0] resp = value[19:18];
  int unsigned        slot = value[22:20];
  string              name = is_write ? "WRITE_ERR" : "READ_ERR";
  vtnr_model_frame    frame;

  if (value == 32'h0) begin
    foreach (fault_frames[n]) begin
      bit answered;
      if (!fault_frames[n].events[is_write ? EV_WRITE_ERR : EV_READ_ERR]) continue;
      answered = is_write ? fault_sof.exists(n + 6) && fault_sof[n+6] + FAULT_SLACK < record.cycle :
          fault_done.exists(n) && fault_done[n] + FAULT_SLACK < record.cycle;
      if (answered)
        vtnr_tb_log::error($sformatf(
                           "%s: %s reads zero at cycle %0d after frame %0d failed", when, name,
                           record.cycle, n));
    end
    return;
  end

  if (value[31:23] != 0 || (is_write && index != 0) || resp < 2)
    vtnr_tb_log::error($sformatf("%s: %s 0x%08h has a field out of its range", when, name, value));
  if (number >= fault_sof_count)
    vtnr_tb_log::error($sformatf(
                       "%s: %s 0x%08h charges frame %0d, only %0d frames begun",
                       when,
                       name,
                       value,
                       number,
                       fault_sof_count
                       ));
  if (is_write ? slot != number % NUM_SLOTS : (number < index + 1 ||
                                                slot != (number - index - 1) % NUM_SLOTS))
    vtnr_tb_log::error($sformatf(
                       "%s: %s 0x%08h, frame %0d index %0d does not use slot %0d",
                       when,
                       name,
                       value,
                       number,
                       index,
                       slot
                       ));
  if (resolve == 0) return;

  // a frame cut short by a reset is never closed by the model
  if (!fault_frames.exists(number)) begin
    if (resolve > 1)
      vtnr_tb_log::error($sformatf(
                         "%s: %s 0x%08h charges frame %0d, which the model never closed",
                         when, name, value, number));
    return;
  end
  frame = fault_frames[number];
  if (!(frame.events[is_write ? EV_WRITE_ERR : EV_READ_ERR] ||
        (!is_write && frame.events_optional[EV_READ_ERR])))
    vtnr_tb_log::error($sformatf(
                       "%s: %s 0x%08h charges frame %0d, whose model has no %s",
                       when,
                       name,
                       value,
                       number,
                       name
                       ));
  if (!is_write && index >= frame.num_refs)
    vtnr_tb_log::error($sformatf(
                       "%s: READ_ERR 0x%08h names index %0d, frame %0d has %0d references",
                       when,
                       value,
                       index,
                       number,
                       frame.num_refs
                       ));
  if (!is_write && index < frame.num_refs && slot != frame.ref_frame[index] % NUM_SLOTS)
    vtnr_tb_log::error($sformatf(
                       "%s: READ_ERR 0x%08h names slot %0d, frame %0d index %0d is frame %0d",
                       when,
                       value,
                       slot,
                       number,
                       index,
                       frame.ref_frame[index]
                       ));
  if (!fault_resp_possible(is_write, frame.cfg, slot, resp))
    vtnr_tb_log::error($sformatf(
                       "%s: %s 0x%08h, no %s range of slot %0d answers %0d",
                       when,
                       name,
                       value,
                       is_write ? "write" : "read",
                       slot,
                       resp
                       ));
endfunction

// READ_ERR and WRITE_ERR hold the last failed burst (sections 4.1 and 9.2).
// A burst may reach the register from its first failing beat up to the slack
// after its last beat, so the record may name any burst that no later burst
// surely overtook. A burst overtakes another when its first failing beat
// comes after the other's last beat plus the slack and its own last beat
// plus the slack has passed. Either failing response of one read burst is
// accepted in RESP, which is looser than the first failing beat's response
// that the specification gives.
function automatic void fault_record_exact(bit is_write, fault_record_t record, string when);
  string           name = is_write ? "WRITE_ERR" : "READ_ERR";
  longint unsigned at = record.cycle;
  longint unsigned newest = 0;
  bit              sure = 1'b0;
  int unsigned     allowed = 0;
  bit              match = 1'b0;
  string           options = "";

  foreach (fault_failures[is_write][i]) begin
    fault_failure_t failure = fault_failures[is_write][i];
    if (failure.done && failure.last + fault_record_slack < at) begin
      sure = 1'b1;
      if (failure.first > newest) newest = failure.first;
    end
  end

  if (record.value == 32'h0) begin
    if (sure)
      vtnr_tb_log::error($sformatf(
                         "%s: %s reads zero at cycle %0d, a %s burst failed at cycle %0d",
                         when,
                         name,
                         at,
                         is_write ? "write" : "read",
                         newest
                         ));
    return;
  end

  foreach (fault_failures[is_write][i]) begin
    fault_failure_t failure = fault_failures[is_write][i];
    if (failure.first >= at) continue;
    if (sure && failure.done && failure.last + fault_record_slack < newest) continue;
    allowed++;
    if (allowed <= 4)
      options = {options, $sformatf(" 0x%08h (cycle %0d)", failure.value, failure.first)};
    if (record.value[31:20] == failure.value[31:20] && record.value[17:0] == failure.value[17:0] &&
          failure.resps[record.value[19:18]])
      match = 1'b1;
  end

  fault_exact_records++;
  if (fault_failures[is_write].size() > 1) fault_exact_several++;
  if (allowed > 1) fault_exact_open++;
  if (!match)
    vtnr_tb_log::error($sformatf(
                       "%s: %s 0x%08h at cycle %0d is not the last failed burst, %0d failed in this reset epoch, %0d may stand:%s",
                       when,
                       name,
                       record.value,
                       at,
                       fault_failures[is_write].size(),
                       allowed,
                       options
                       ));
endfunction

// STATUS READ_ERR and WRITE_ERR against the failed bursts at the port. A
// burst after the last clear must have set its bit, and a bit set needs a
// burst that may have reached it after that clear. The clear is taken a few
// cycles wide, because its cycle is noted after the APB write.
function automatic void fault_status_sticky(logic [31:0] status, longint unsigned at, string when);
  for (int is_write = 0; is_write < 2; is_write++) begin
    int      bit_index = is_write ? EV_WRITE_ERR : EV_READ_ERR;
    bit      must = 1'b0;
    bit      may = 1'b0;
    longint  cleared = longint'(fault_cleared[bit_index]);
    longint unsigned due = 0;
    foreach (fault_failures[is_write][i]) begin
      fault_failure_t failure = fault_failures[is_write][i];
      if (failure.first > cleared && failure.done && failure.last + fault_record_slack < at) begin
        must = 1'b1;
        due  = failure.first;
      end
      if (failure.first < at &&
            (!failure.done || longint'(failure.last + fault_record_slack) + 4 >= cleared))
        may = 1'b1;
    end
    fault_sticky_checks++;
    if (must && !status[bit_index])
      vtnr_tb_log::error($sformatf(
                         "%s: STATUS 0x%02h at cycle %0d lacks %s, a burst failed at cycle %0d after its clear at %0d",
                         when,
                         status[6:0],
                         at,
                         is_write ? "WRITE_ERR" : "READ_ERR",
                         due,
                         cleared
                         ));
    if (!may && status[bit_index])
      vtnr_tb_log::error($sformatf(
                         "%s: STATUS 0x%02h at cycle %0d sets %s, no %s burst failed at the port since its clear at %0d",
                         when,
                         status[6:0],
                         at,
                         is_write ? "WRITE_ERR" : "READ_ERR",
                         is_write ? "write" : "read",
                         cleared
                         ));
  end
endfunction

task automatic fault_read_records();
  fault_record_t record;
  apb.read(REG_READ_ERR, record.value);
  record.cycle = s_if.cycle;
  fault_record_rules(1'b0, record, 0, "in traffic");
  fault_record_exact(1'b0, record, "in traffic");
  if (record.value != 0 &&
        (fault_read_seen.size() == 0 || fault_read_seen[$].value != record.value))
    fault_read_seen.push_back(record);
  apb.read(REG_WRITE_ERR, record.value);
  record.cycle = s_if.cycle;
  fault_record_rules(1'b1, record, 0, "in traffic");
  fault_record_exact(1'b1, record, "in traffic");
  if (record.value != 0 &&
        (fault_write_seen.size() == 0 || fault_write_seen[$].value != record.value))
    fault_write_seen.push_back(record);
  fault_records_read++;
endtask

// Every record seen in the epoch, against the model frames it names.
function automatic void fault_resolve_records(string when, int resolve);
  foreach (fault_read_seen[i]) fault_record_rules(1'b0, fault_read_seen[i], resolve, when);
  foreach (fault_write_seen[i]) fault_record_rules(1'b1, fault_write_seen[i], resolve, when);
  fault_read_seen.delete();
  fault_write_seen.delete();
endfunction

// ===========================================================================
// STATE and statistics
// ===========================================================================

task automatic fault_check_state();
  logic        [31:0] state;
  int unsigned        begun_before = monitor.frames_begun;
  apb.read(REG_STATE, state);
  if (rst_n !== 1'b1) return;
  if (state[31:16] + 1 < begun_before || state[31:16] > monitor.frames_begun + 1)
    vtnr_tb_log::error($sformatf(
                       "STATE 0x%08h in traffic, FRAME_COUNT outside %0d to %0d",
                       state,
                       begun_before,
                       monitor.frames_begun
                       ));
  if (begun_before > 0 && state[0] !== 1'b1)
    vtnr_tb_log::error($sformatf("STATE 0x%08h: ACTIVE low after frame %0d began", state, begun_before));
  if (state[15:3] != 0) vtnr_tb_log::error($sformatf("STATE 0x%08h: reserved bits set", state));
endtask

// Word 69 is read before and after the others. When both reads agree, no
// swap came between them, so every word read belongs to that frame.
task automatic fault_sample_stats();
  int unsigned words[$];
  logic [31:0] values[$];
  logic [31:0] head;
  logic [31:0] tail;

  words = '{70, 68, 64 + $urandom_range(0, 3), $urandom_range(0, 63), $urandom_range(0, 63),
            $urandom_range(71, 255)};
  apb.read(REG_STATS + 12'(69 * 4), head);
  foreach (words[i]) begin
    logic [31:0] data;
    apb.read(REG_STATS + 12'(words[i] * 4), data);
    values.push_back(data);
  end
  apb.read(REG_STATS + 12'(69 * 4), tail);
  if (head !== tail) begin
    fault_stats_split++;
    return;
  end
  words.push_back(69);
  values.push_back(head);
  foreach (words[i]) begin
    fault_stats_seen_t seen;
    seen.number = head[31:16];
    seen.word   = words[i];
    seen.value  = values[i];
    fault_stats_open.push_back(seen);
  end
  fault_resolve_stats(1'b0);
endtask

function automatic void fault_resolve_stats(bit epoch_end);
  fault_stats_seen_t left[$];
  foreach (fault_stats_open[i]) begin
    fault_stats_seen_t seen = fault_stats_open[i];
    vtnr_model_frame   frame;
    if (!fault_frames.exists(seen.number)) begin
      if (epoch_end) fault_stats_dropped++;
      else left.push_back(seen);
      continue;
    end
    frame = fault_frames[seen.number];
    fault_stats_words++;
    fault_stats_frames[fault_resets * 65536 + seen.number] = 1;
    if (seen.value !== frame.stats[seen.word])
      vtnr_tb_log::error($sformatf(
                         "STATS word %0d of frame %0d read in traffic: expected 0x%08h got 0x%08h",
                         seen.word,
                         seen.number,
                         frame.stats[seen.word],
                         seen.value
                         ));
  end
  fault_stats_open = left;
endfunction

// ===========================================================================
// Register traffic
// ===========================================================================

task automatic fault_poke_loop();
  while (!fault_stop) begin
    repeat ($urandom_range(fault_poke_gap / 4, fault_poke_gap)) @(posedge clk);
    if (fault_hold || fault_stop) continue;
    fault_busy = 1'b1;
    fault_status_irq();
    if ($urandom_range(0, 1) == 0) begin
      fault_clear_status();
      fault_status_irq();
    end
    if ($urandom_range(0, 1) == 0) fault_read_records();
    if ($urandom_range(0, 2) == 0) fault_check_state();
    if ($urandom_range(0, 1) == 0) fault_sample_stats();
    if ($urandom_range(0, 9) == 0) apb.write(REG_IRQ_ENABLE, 32'($urandom_range(0, 127)));
    fault_busy = 1'b0;
  end
endtask

task automatic fault_pause();
  fault_hold = 1'b1;
  while (fault_busy) @(posedge clk);
endtask

// ===========================================================================
// Quiet points and resets
// ===========================================================================

task automatic fault_quiet_check(string when);
  logic [31:0] status;
  fault_pause();
  wait_source_idle();
  while (scoreboard.pending()) @(posedge clk);
  wait_quiet();
  repeat (200) @(posedge clk);
  fault_quiet_checks++;
  apb.read(REG_STATUS, status);
  fault_status_quiet(status, when);
  fault_read_records();
  fault_resolve_records(when, 2);
  fault_resolve_stats(1'b0);
  if (scoreboard.last_compared != null && fault_frames.exists(scoreboard.last_compared.frame_num)
      && fault_frames[scoreboard.last_compared.frame_num] == scoreboard.last_compared)
    check_stats(scoreboard.last_compared);
  check_irq(when);
  fault_hold = 1'b0;
endtask

task automatic fault_program(vtnr_tb_cfg set);
  apb.write(REG_IRQ_ENABLE, 32'($urandom_range(0, 127)));
  commit_set(set);
endtask

// ===========================================================================
// Test
// ===========================================================================

// Moving content on a small random set, with failing read and write ranges,
// memory and video stalls, register traffic and resets at random cycles.
task automatic test_fault_random();
  int unsigned      block16 = 2;
  int unsigned      history = 0;
  int unsigned      reads = $urandom_range(0, 6);
  int unsigned      writes = $urandom_range(0, 3);
  int unsigned      wide = $urandom_range(0, 2);
  int unsigned      resets = $urandom_range(0, 2);
  int unsigned      quiet = 1;
  int unsigned      actions = 1;
  int unsigned      frames;
  int unsigned      reset_at[$];
  bit               reset_now;
  vtnr_motion_scene moving;

  void'($value$plusargs("block16=%d", block16));
  void'($value$plusargs("hist=%d", history));
  void'($value$plusargs("rderr=%d", reads));
  void'($value$plusargs("wrerr=%d", writes));
  void'($value$plusargs("wide=%d", wide));
  void'($value$plusargs("resets=%d", resets));
  void'($value$plusargs("quiet=%d", quiet));
  void'($value$plusargs("actions=%d", actions));
  void'($value$plusargs("poke_gap=%d", fault_poke_gap));
  void'($value$plusargs("gap_every=%d", fault_gap_every));
  void'($value$plusargs("gap_max=%d", fault_gap_max));
  void'($value$plusargs("record_slack=%d", fault_record_slack));
  frames = frames_override != 0 ? frames_override : 12;
  for (int unsigned i = 0; i < resets; i++) reset_at.push_back($urandom_range(1, frames - 2));

  reset_block($urandom_range(2, 20));
  fault_new_epoch();
  scoreboard.keep = 1'b1;
  cfg = motion_random_set(0, block16, 0, history, 0, 0, 1);
  if (history == 0) cfg.hist_depth = $urandom_range(2, 5);
  fault_map_slots(cfg);
  fault_watch = 1'b1;
  moving = motion_random_scene(cfg);
  fault_memory();
  source.gap_percent = $urandom_range(0, 2) == 0 ? $urandom_range(0, 50) : 0;
  sink.ready_percent = $urandom_range(0, 2) == 0 ? $urandom_range(40, 100) : 100;
  fault_program(cfg);
  fault_random_ranges(cfg, reads, writes, wide);
  vtnr_tb_log::info($sformatf(
                    "%0d frames, %0d narrow read and %0d narrow write ranges, %0d wide, resets before frames %p, source gaps %0d%%, sink ready %0d%%, register traffic every %0d cycles, a long gap every %0d cycles of up to %0d",
                    frames,
                    reads,
                    writes,
                    wide,
                    reset_at,
                    source.gap_percent,
                    sink.ready_percent,
                    fault_poke_gap,
                    fault_gap_every,
                    fault_gap_max
                    ));

  fork
    fault_track_loop();
    fault_poke_loop();
    fault_gap_loop();
  join_none

  for (int unsigned f = 0; f < frames; f++) begin
    int unsigned beats = cfg.width * cfg.height;

    // at most one frame queued ahead
    wait_queued_below(beats);
    void'(send_frame(moving));

    reset_now = 1'b0;
    foreach (reset_at[i]) if (reset_at[i] == f + 1 && f + 1 < frames) reset_now = 1'b1;
    if (reset_now) begin
      vtnr_model_frame pending[$];

      // The next frame is queued too, so that the reset meets traffic.
      void'(send_frame(moving));
      repeat ($urandom_range(0, beats + beats / 2)) @(posedge clk);
      fault_pause();
      fault_resolve_records("before a reset", 1);
      fault_resolve_stats(1'b1);
      vtnr_tb_log::info($sformatf(
                        "reset after frame %0d was sent, %0d beats queued, %0d frames begun, %0d reads and %0d writes outstanding",
                        f,
                        source.queued(),
                        monitor.frames_begun,
                        u_mem.reads_outstanding(),
                        u_mem.writes_outstanding()
                        ));
      if (u_mem.writes_outstanding() > 0) fault_reset_busy++;
      pending = scoreboard.dram_pending;
      reset_block($urandom_range(1, 20));
      fault_check_reset(pending);
      fault_new_epoch();
      fault_resets++;
      if ($urandom_range(0, 1)) fault_memory();
      fault_program(cfg);
      moving = motion_random_scene(cfg);
      fault_hold = 1'b0;
      continue;
    end
    if (f == 0 || f + 1 == frames) continue;
    if (quiet && $urandom_range(0, 5) == 0) begin
      fault_quiet_check($sformatf("quiet after frame %0d", f));
      continue;
    end
    if (!actions || $urandom_range(0, 4) != 0) continue;

    wait_queued_below(beats / 2);
    case ($urandom_range(0, 2))
      0: begin
        apb.write(REG_CTRL, CTRL_ENABLE | CTRL_FLUSH);
        vtnr_tb_log::info("flush requested");
      end
      1: begin
        cfg.weight    = $urandom_range(0, 256);
        cfg.excl_mult = $urandom_range(0, 255);
        cfg.penalty   = $urandom_range(0, 255);
        commit_set(cfg);
      end
      default: begin
        cfg.hist_depth = $urandom_range(1, 5);
        commit_set(cfg);
      end
    endcase
  end

  // drain, then the closing checks of the run see a cleared STATUS
  fault_stop = 1'b1;
  fault_pause();
  drain_pass();
  fault_check_failed_left("end of run");
  u_mem.set_ready_percent(fault_ar_percent, fault_aw_percent, fault_w_percent);
  u_mem.set_resp_gap_percent(fault_r_gap, fault_b_gap);
  sink.hold     = 1'b0;
  source.paused = 1'b0;
  fault_quiet_check("end of run");
  fault_resolve_stats(1'b1);
  apb.write(REG_STATUS, 32'h7F);
  scoreboard.clear_events();
  vtnr_tb_log::info($sformatf(
                    "fault records: %0d compared with the port, %0d with several failed bursts before them, %0d with more than one that may stand, %0d STATUS error-bit checks",
                    fault_exact_records,
                    fault_exact_several,
                    fault_exact_open,
                    fault_sticky_checks
                    ));
  vtnr_tb_log::info($sformatf(
                    "fault slots: %0d compared at a reset, %0d in flight at a reset, %0d resets with writes outstanding, %0d frames with a failed write compared, %0d failed beats skipped",
                    fault_reset_slots,
                    fault_reset_open,
                    fault_reset_busy,
                    fault_failed_slots,
                    fault_beats_skipped
                    ));
  vtnr_tb_log::info($sformatf(
                    "fault run: %0d resets, %0d long gaps, %0d STATUS reads, %0d interrupt checks, %0d clears, %0d record reads, %0d STATS words of %0d frames compared in traffic, %0d samples split by a swap, %0d lost to a reset, %0d quiet checks",
                    fault_resets,
                    fault_gaps,
                    fault_status_reads,
                    fault_irq_checks,
                    fault_clears,
                    fault_records_read,
                    fault_stats_words,
                    fault_stats_frames.size(),
                    fault_stats_split,
                    fault_stats_dropped,
                    fault_quiet_checks
                    ));
endtask

// ===========================================================================
// Dispatch
// ===========================================================================

task automatic run_fault_random_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "fault_random": test_fault_random();
    default:        known = 1'b0;
  endcase
endtask
