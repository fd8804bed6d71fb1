// =============================================================================
// tb_tests_write_fail.svh : single failed write bursts at block row edges
// =============================================================================

// ===========================================================================
// Chosen burst
// ===========================================================================

localparam int WRITE_FAIL_FIELD = 0;
localparam int WRITE_FAIL_DEC = 1;
localparam int WRITE_FAIL_FRAME = 2;

// The memory fails the nth burst that meets [burst_lo, burst_hi), and the
// model is given [model_lo, model_hi), the bytes of the rows that the
// specification charges with it.
typedef struct {
  longint unsigned burst_lo;
  longint unsigned burst_hi;
  int unsigned     nth;
  longint unsigned model_lo;
  longint unsigned model_hi;
  int unsigned     fail_row;
} write_fail_t;

// Field: at an odd blocks_x the last entry of row 0 and the first of row 1
// share one beat. Row 0 writes it first, and the second burst that meets it
// is the first field write of row 1. Its data is undefined, so entry
// blocks_x - 1 of row 0 may be lost too, and the slot fails from row 0.
// Decimated and frame regions: no beat holds samples of two block rows, so
// the first burst that meets the first beat of row 1 must fail row 1 only.
function automatic write_fail_t write_fail_place(vtnr_tb_cfg set, int region, int unsigned slot);
  vtnr_tb_geom     geom = new(set.width, set.height, set.block16);
  longint unsigned base = set.slot_base[slot];
  longint unsigned dec_base = base + longint'(geom.frame_pages) * 4096;
  longint unsigned field_base = dec_base + longint'(geom.dec_pages) * 4096;
  int unsigned     first_line;
  int unsigned     stop_line;
  write_fail_t     place;

  case (region)
    WRITE_FAIL_FIELD: begin
      if (geom.blocks_x % 2 == 0)
        vtnr_tb_log::error($sformatf(
                           "blocks_x %0d is even, no field beat is shared by two rows",
                           geom.blocks_x));
      place.burst_lo = field_base + longint'((geom.blocks_x - 1) / 2) * 32;
      place.burst_hi = place.burst_lo + 32;
      place.nth      = 2;
      place.model_lo = place.burst_lo;
      place.model_hi = place.burst_hi;
      place.fail_row = 0;
    end
    WRITE_FAIL_DEC: begin
      first_line     = geom.block / 4;
      stop_line      = 2 * geom.block / 4;
      if (stop_line > geom.dec_height) stop_line = geom.dec_height;
      place.burst_lo = dec_base + longint'(first_line) * geom.dec_stride * 32;
      place.burst_hi = place.burst_lo + 32;
      place.nth      = 1;
      place.model_lo = place.burst_lo;
      place.model_hi = dec_base + longint'(stop_line) * geom.dec_stride * 32;
      place.fail_row = 1;
    end
    default: begin
      place.burst_lo = base + longint'(geom.block) * 32;
      place.burst_hi = place.burst_lo + 32;
      place.nth      = 1;
      place.model_lo = place.burst_lo;
      place.model_hi = base + longint'(2 * geom.block) * 32;
      place.fail_row = 1;
    end
  endcase
  return place;
endfunction

// ===========================================================================
// Checks of one pass
// ===========================================================================

// The memory failed exactly the chosen burst, and the model charges the
// frame from the expected row.
task automatic write_fail_check_burst(write_fail_t place, int region, int unsigned failed_frame,
                                      vtnr_model_frame frame, logic [1:0] resp);
  longint unsigned addr;
  int unsigned     len;
  logic            [1:0] got_resp;
  longint unsigned stop;

  if (u_mem.burst_faults_hit() != 1) begin
    vtnr_tb_log::error($sformatf(
                       "%0d bursts met [0x%010h, 0x%010h), so burst %0d was %0s",
                       u_mem.burst_fault_seen(0),
                       place.burst_lo,
                       place.burst_hi,
                       place.nth,
                       u_mem.burst_faults_hit() == 0 ? "never failed" : "not the only one failed"
                       ));
    return;
  end
  u_mem.burst_fault_hit(0, addr, len, got_resp);
  stop = addr + (longint'(len) + 1) * 32;
  vtnr_tb_log::info($sformatf(
                    "failed burst [0x%010h, 0x%010h), %0d bursts met the chosen beat",
                    addr,
                    stop,
                    u_mem.burst_fault_seen(0)
                    ));

  // a burst that leaves the rows given to the model belongs to two rows
  if (region != WRITE_FAIL_FIELD && (addr < place.model_lo || stop > place.model_hi))
    vtnr_tb_log::error($sformatf(
                       "failed burst [0x%010h, 0x%010h) leaves block row %0d at [0x%010h, 0x%010h)",
                       addr,
                       stop,
                       place.fail_row,
                       place.model_lo,
                       place.model_hi
                       ));

  if (frame == null) return;
  if (!frame.write_failed || frame.write_fail_row != place.fail_row)
    vtnr_tb_log::error($sformatf(
                       "model frame %0d: write failed %0b from row %0d, expected from row %0d",
                       failed_frame,
                       frame.write_failed,
                       frame.write_fail_row,
                       place.fail_row
                       ));
endtask

// Every later frame that references the failed frame excludes it from the
// failed row on, and its field in DRAM matches the model.
task automatic write_fail_check_refs(int unsigned first_kept, int unsigned failed_frame,
                                     int unsigned frames, string what);
  for (int unsigned f = failed_frame + 1; f < frames; f++) begin
    vtnr_model_frame frame = scoreboard.kept[first_kept+f];
    int unsigned     index = f - failed_frame - 1;
    if (frame.frame_num != f) begin
      vtnr_tb_log::error($sformatf("%s: model frame %0d kept where frame %0d was expected", what,
                                   frame.frame_num, f));
      continue;
    end
    if (index < frame.num_refs && !frame.read_failed[index])
      vtnr_tb_log::error($sformatf(
                         "%s: model frame %0d does not exclude index %0d, frame %0d",
                         what,
                         f,
                         index,
                         failed_frame
                         ));
    vtnr_tb_log::info($sformatf(
                      "%s frame %0d: %0d references, failed 0x%01h, %0d composed vectors compared in DRAM",
                      what,
                      f,
                      frame.num_refs,
                      frame.read_failed,
                      check_composed(frame, what)
                      ));
  end
endtask

// ===========================================================================
// Test
// ===========================================================================

// Frame 3 is the only frame written to slot 3. One write burst of it fails,
// first with its data dropped and then, after a reset, with every byte of
// its beats garbled. Frames 4 to 7 reference frame 3 as indexes 0 to 3. Each
// frame is drained on its own, so its statistics window is compared, and
// WRITE_ERR is compared after frame 3.
task automatic test_write_fail(int region);
  int unsigned      block16 = 1;
  int unsigned      width = 72;
  int unsigned      height = 64;
  int unsigned      history = 5;
  int unsigned      frames = 8;
  int unsigned      failed_frame = 3;
  int unsigned      slot = failed_frame % NUM_SLOTS;
  int               effects[2] = '{0, 2};
  int               resp_code = (seed % 2 == 1) ? 2 : 3;
  logic       [1:0] resp;
  write_fail_t      place;
  vtnr_motion_scene moving;

  void'($value$plusargs("block16=%d", block16));
  void'($value$plusargs("width=%d", width));
  void'($value$plusargs("height=%d", height));
  void'($value$plusargs("hist=%d", history));
  void'($value$plusargs("resp=%d", resp_code));
  resp = 2'(resp_code);
  if (history < 3) vtnr_tb_log::error($sformatf("HISTORY %0d reads no field", history));

  cfg = motion_set(width, height, block16[0]);
  cfg.hist_depth = history;
  place = write_fail_place(cfg, region, slot);
  scoreboard.keep = 1'b1;
  vtnr_tb_log::info($sformatf(
                    "burst %0d meeting [0x%010h, 0x%010h) of frame %0d answers %0d, slot failed from row %0d",
                    place.nth,
                    place.burst_lo,
                    place.burst_hi,
                    failed_frame,
                    resp,
                    place.fail_row
                    ));

  foreach (effects[pass]) begin
    int unsigned first_kept = scoreboard.kept.size();
    int unsigned first_compared = scoreboard.frames_compared;
    string       what = $sformatf("data %0s", effects[pass] == 0 ? "dropped" : "garbled");

    if (pass > 0) begin
      drain_pass();
      clear_slots(cfg);
    end
    reset_block(10);
    model.clear_errors();
    model.add_write_error(place.model_lo, place.model_hi, resp_code);
    u_mem.clear_burst_faults();
    u_mem.add_burst_fault(place.burst_lo, place.burst_hi, place.nth, resp, effects[pass]);
    random_memory();
    moving = new(width, height, cfg.depth_bits());
    moving.set_steps('{6, -3}, '{-5, 2});
    moving.speckle_percent = 5;
    apb.write(REG_IRQ_ENABLE, 32'h1 << EV_WRITE_ERR);
    commit_set(cfg);

    for (int unsigned f = 0; f < frames; f++) begin
      void'(send_frame(moving));
      wait_source_idle();
      while (scoreboard.frames_compared < first_compared + f + 1) @(posedge clk);
      wait_quiet();
      check_stats(scoreboard.last_compared);
      if (f == failed_frame) begin
        write_fail_check_burst(place, region, failed_frame, scoreboard.kept[first_kept+f], resp);
        apb.check(REG_STATUS, 32'h1 << EV_WRITE_ERR, 32'h1 << EV_WRITE_ERR, "WRITE_ERR bit");
        apb.check(REG_WRITE_ERR, {9'b0, 3'(slot), resp, 2'd0, 16'(failed_frame)}, 32'h007C_FFFF,
                  $sformatf("record of frame %0d", failed_frame));
        check_irq("after the failed write");
      end
    end
    write_fail_check_refs(first_kept, failed_frame, frames, what);
  end
  status_must_set[EV_WRITE_ERR] = 1'b1;
endtask

// ===========================================================================
// Selection
// ===========================================================================

// runs the named test and sets known, or leaves known clear for another name
task automatic run_write_fail_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "write_fail_field": test_write_fail(WRITE_FAIL_FIELD);
    "write_fail_dec":   test_write_fail(WRITE_FAIL_DEC);
    "write_fail_frame": test_write_fail(WRITE_FAIL_FRAME);
    default:            known = 1'b0;
  endcase
endtask
