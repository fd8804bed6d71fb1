// =============================================================================
// tb_tests_review.svh : directed tests of history, errors and write holds
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================

// mean absolute deviation of the block reaches 8 x 2^(D-8), as in the accuracy test
function automatic bit block_textured(vtnr_model_frame frame, int bx, int by);
  int     block = frame.cfg.block16 ? 16 : 8;
  int     width = int'(frame.cfg.width);
  int     height = int'(frame.cfg.height);
  longint threshold = longint'(8) << (vtnr_model::depth_bits(frame.cfg.depth_code) - 8);
  longint sum = 0;
  longint dev = 0;
  int     mean;

  for (int j = 0; j < block; j++)
  for (int i = 0; i < block; i++)
  sum += frame.stored_pix[clamp_int(by * block + j, 0, height - 1) * width +
                          clamp_int(bx * block + i, 0, width - 1)];
  mean = int'((sum + block * block / 2) / (block * block));
  for (int j = 0; j < block; j++)
  for (int i = 0; i < block; i++) begin
    int value = frame.stored_pix[clamp_int(by * block + j, 0, height - 1) * width +
                                 clamp_int(bx * block + i, 0, width - 1)];
    dev += (value > mean) ? value - mean : mean - value;
  end
  return dev >= threshold * block * block;
endfunction

// first model frame of that number kept by the scoreboard
function automatic vtnr_model_frame kept_frame(int unsigned number);
  foreach (scoreboard.kept[i]) if (scoreboard.kept[i].frame_num == number) return scoreboard.kept[i];
  vtnr_tb_log::error($sformatf("model frame %0d was not kept", number));
  return null;
endfunction

function automatic longint unsigned field_base_of(vtnr_model_frame frame);
  vtnr_tb_geom geom = new(frame.cfg.width, frame.cfg.height, frame.cfg.block16);
  return frame.cfg.slot_base[frame.slot] + longint'(geom.frame_pages + geom.dec_pages) * 4096;
endfunction

// Composed vectors (indexes 1 to 3) of every entry whose flag is set, read
// from DRAM and compared with the model. Returns the number compared.
function automatic int unsigned check_composed(vtnr_model_frame frame, string what);
  vtnr_tb_geom     geom = new(frame.cfg.width, frame.cfg.height, frame.cfg.block16);
  longint unsigned base = field_base_of(frame);
  int unsigned     compared = 0;
  int unsigned     wrong = 0;

  for (int unsigned b = 0; b < geom.blocks_x * geom.blocks_y; b++) begin
    longint unsigned addr = base + longint'(b) * 16;
    logic [7:0] flags = mem_byte(addr + 8);
    if (flags[3:0] !== frame.field_valid[b]) begin
      if (wrong == 0)
        vtnr_tb_log::error($sformatf(
                           "%s: frame %0d block %0d flags 0x%01h, expected 0x%01h",
                           what,
                           frame.frame_num,
                           b,
                           flags[3:0],
                           frame.field_valid[b]
                           ));
      wrong++;
      continue;
    end
    for (int k = 1; k < 4; k++) begin
      logic [7:0] got_x;
      logic [7:0] got_y;
      if (!frame.field_valid[b][k]) continue;
      got_x = mem_byte(addr + 2 * k);
      got_y = mem_byte(addr + 2 * k + 1);
      compared++;
      if (got_x !== frame.field_vx[b][k] || got_y !== frame.field_vy[b][k]) begin
        if (wrong == 0)
          vtnr_tb_log::error($sformatf(
                             "%s: frame %0d block bx=%0d by=%0d index %0d vector (%0d, %0d), model (%0d, %0d), v1 lost %0b",
                             what,
                             frame.frame_num,
                             b % geom.blocks_x,
                             b / geom.blocks_x,
                             k,
                             $signed(got_x),
                             $signed(got_y),
                             $signed(frame.field_vx[b][k]),
                             $signed(frame.field_vy[b][k]),
                             frame.v1_lost[b]
                             ));
        wrong++;
      end
    end
  end
  if (wrong > 1) vtnr_tb_log::error($sformatf("%s: %0d entries wrong", what, wrong));
  return compared;
endfunction

// ===========================================================================
// History depth that drops and returns
// ===========================================================================

// HISTORY is 5 for frames 0 to 4, 2 for frames 5 to 7 and 5 again from frame
// 8. Frame 8 has four references while frame 7 wrote only index 0 of its
// field, so its references 3 and 4 are predicted as k x v1. The first pass
// sends each frame alone and drains the block after it, with the statistics
// window checked, and the second pass runs the frames back to back.
task automatic test_history_drop();
  int unsigned      depths[11] = '{5, 5, 5, 5, 5, 2, 2, 2, 5, 5, 5};
  vtnr_motion_scene moving;
  vtnr_tb_cfg       sets[2];

  reset_block(10);
  sets[0] = motion_set(64, 64, 1'b1);
  sets[1] = sets[0].copy();
  sets[1].hist_depth = 2;
  scoreboard.keep = 1'b1;

  for (int pass = 0; pass < 2; pass++) begin
    int unsigned beats = 0;
    int unsigned first = scoreboard.frames_compared;

    if (pass == 1) begin
      wait_quiet();
      check_dram_remaining();
      reset_block(10);
      clear_slots(sets[0]);
      random_memory();
      source.gap_percent = 10;
      sink.ready_percent = 80;
    end
    moving = new(64, 64, sets[0].depth_bits());
    moving.set_steps('{6}, '{-5});
    moving.speckle_percent = 10;

    foreach (depths[f]) begin
      if (f == 0 || depths[f] != depths[f-1]) begin
        if (f > 0 && pass == 1) wait_queued_below(beats / 2);
        cfg = sets[depths[f] == 5 ? 0 : 1];
        commit_set(cfg);
      end
      beats = send_frame(moving);
      if (pass == 0) begin
        wait_source_idle();
        while (scoreboard.frames_compared < first + f + 1) @(posedge clk);
        wait_quiet();
        check_stats(scoreboard.last_compared);
      end
    end
    wait_source_idle();
    while (scoreboard.frames_compared < first + $size(depths)) @(posedge clk);
    wait_quiet();

    // the model's own view of the case
    for (int f = 0; f < $size(depths); f++) begin
      vtnr_model_frame frame = scoreboard.kept[scoreboard.kept.size()-$size(depths)+f];
      int unsigned want_refs = (f < 5) ? f : ((f < 8) ? 1 : 4);
      bit [2:0] far_flags = '0;
      if (frame.frame_num != f) begin
        vtnr_tb_log::error($sformatf("pass %0d: model frame %0d kept where frame %0d was expected",
                                     pass, frame.frame_num, f));
        continue;
      end
      if (frame.num_refs != want_refs)
        vtnr_tb_log::error($sformatf(
                           "pass %0d: model frame %0d has %0d references, expected %0d",
                           pass, f, frame.num_refs, want_refs));
      foreach (frame.field_valid[b]) far_flags |= frame.field_valid[b][3:1];
      if (f == 7 && far_flags != 0)
        vtnr_tb_log::error($sformatf(
                           "pass %0d: model frame 7 sets flags 0x%01h beyond index 0", pass,
                           far_flags));
      if (f >= 8)
        vtnr_tb_log::info($sformatf(
                          "pass %0d frame %0d: %0d composed vectors compared in DRAM", pass, f,
                          check_composed(frame, $sformatf("history drop pass %0d", pass))));
    end
  end
endtask

// ===========================================================================
// Read error on one tile of reference 1, three memory timings
// ===========================================================================

// Content moves 3 pixels right per frame at 8x8 blocks. Reads of one tile of
// frame 4 (strip 3, lines 40 to 47) fail, so frame 5 loses v1 in the blocks
// whose fine window meets it and composes from the nearest good v1 to the
// left. The same input runs with three memory timings, and the output, every
// slot word, STATUS and READ_ERR must be equal. In frame 5 every interior
// textured block must keep references 2 to 4.
task automatic test_read_error_timing();
  localparam int PASSES = 3;
  localparam int FRAMES = 9;
  pix_array_t                       inputs    [$];
  beat_t                            first_out [$];
  logic            [AXI_DATA_W-1:0] first_slots[$];
  logic            [          31:0] first_status;
  logic            [          31:0] first_read_err;
  longint unsigned                  low;
  longint unsigned                  high;
  vtnr_tb_geom                      geom;
  vtnr_motion_scene                 moving;

  reset_block(10);
  cfg    = motion_set(96, 96, 1'b0);
  geom   = new(cfg.width, cfg.height, cfg.block16);
  moving = new(cfg.width, cfg.height, cfg.depth_bits());
  moving.set_steps('{12}, '{0});
  moving.speckle_percent = 5;
  repeat (FRAMES) inputs.push_back(moving.next_frame());

  low  = cfg.slot_base[4] + (longint'(3) * geom.height_pad + 40) * 32;
  high = low + 8 * 32;
  u_mem.add_error_range(1'b0, low, high, 2'b10);
  model.add_read_error(low, high, 2);
  vtnr_tb_log::info($sformatf("reads of [0x%010h, 0x%010h) answer SLVERR", low, high));

  for (int pass = 0; pass < PASSES; pass++) begin
    logic [31:0] status;
    logic [31:0] read_err;

    if (pass > 0) begin
      reset_block(10);
      clear_slots(cfg);
    end
    case (pass)
      0: begin
        u_mem.set_read_latency(20);
        u_mem.set_ready_percent(100, 100, 100);
        u_mem.set_resp_gap_percent(0, 0);
        u_mem.set_reorder(1'b0);
        u_mem.write_mode = 0;
      end
      1: begin
        u_mem.set_read_latency(200);
        u_mem.set_ready_percent(70, 70, 70);
        u_mem.set_resp_gap_percent(30, 30);
        u_mem.set_reorder(1'b1);
        u_mem.rng_state = 32'h2545_F491 ^ seed;
      end
      default: begin
        u_mem.set_read_latency(90);
        u_mem.set_ready_percent(45, 60, 55);
        u_mem.set_resp_gap_percent(15, 40);
        u_mem.set_reorder(1'b1);
        u_mem.rng_state = 32'h9E37_79B9 ^ (seed << 3);
        u_mem.write_mode = 1;
      end
    endcase
    vtnr_tb_log::info($sformatf("pass %0d", pass));
    sink.kept.delete();
    sink.keep = 1'b1;
    scoreboard.keep = (pass == 0);
    apb.write(REG_IRQ_ENABLE, 32'h1 << EV_READ_ERR);
    commit_set(cfg);
    foreach (inputs[f]) begin
      int where;
      source.push(vtnr_scene::build(inputs[f], cfg.width, cfg.height, SHAPE_NORMAL, where));
    end
    drain_pass();
    sink.keep = 1'b0;
    u_mem.write_mode = 0;

    apb.read(REG_STATUS, status);
    apb.read(REG_READ_ERR, read_err);
    if (status[EV_READ_ERR] !== 1'b1)
      vtnr_tb_log::error($sformatf("pass %0d: READ_ERR not set in STATUS", pass));

    if (pass == 0) begin
      vtnr_model_frame frame = kept_frame(5);
      int unsigned     lost = 0;
      int unsigned     textured = 0;
      int unsigned     dropped = 0;

      first_out      = sink.kept;
      first_status   = status;
      first_read_err = read_err;
      foreach (cfg.slot_base[s])
      for (int unsigned w = 0; w < geom.slot_pages * 128; w++)
      first_slots.push_back(u_mem.read_word(cfg.slot_base[s] + longint'(w) * 32));
      if (frame == null) continue;

      // references 2 to 4 of frame 5 where the true match lies inside the frame
      for (int by = 0; by < int'(geom.blocks_y); by++)
      for (int bx = 2; bx < int'(geom.blocks_x); bx++) begin
        int b = by * int'(geom.blocks_x) + bx;
        lost += frame.v1_lost[b];
        if (!block_textured(frame, bx, by)) continue;
        textured++;
        if (frame.keep[b][3:1] != 3'b111) begin
          if (dropped == 0)
            vtnr_tb_log::error($sformatf(
                               "frame 5 block bx=%0d by=%0d keeps 0x%01h, v1 lost %0b, vectors to indexes 1 to 3 (%0d, %0d) (%0d, %0d) (%0d, %0d)",
                               bx,
                               by,
                               frame.keep[b],
                               frame.v1_lost[b],
                               $signed(frame.field_vx[b][1]),
                               $signed(frame.field_vy[b][1]),
                               $signed(frame.field_vx[b][2]),
                               $signed(frame.field_vy[b][2]),
                               $signed(frame.field_vx[b][3]),
                               $signed(frame.field_vy[b][3])
                               ));
          dropped++;
        end
      end
      if (lost == 0) vtnr_tb_log::error("frame 5 lost no v1, the failing tile was not reached");
      if (dropped > 1)
        vtnr_tb_log::error($sformatf("frame 5: %0d of %0d textured blocks drop a reference 2 to 4",
                                     dropped, textured));
      vtnr_tb_log::info($sformatf(
                        "frame 5: %0d blocks lost v1, %0d interior textured blocks, %0d composed vectors compared in DRAM",
                        lost,
                        textured,
                        check_composed(frame, "read error timing")));
      continue;
    end

    // later passes against the first
    if (status !== first_status)
      vtnr_tb_log::error($sformatf(
                         "config %s: STATUS 0x%08h in pass 0, 0x%08h in pass %0d",
                         cfg.describe(), first_status, status, pass));
    if (read_err !== first_read_err)
      vtnr_tb_log::error($sformatf(
                         "config %s: READ_ERR 0x%08h in pass 0, 0x%08h in pass %0d",
                         cfg.describe(), first_read_err, read_err, pass));
    if (sink.kept.size() != first_out.size())
      vtnr_tb_log::error($sformatf(
                         "config %s: %0d output pixels in pass 0, %0d in pass %0d",
                         cfg.describe(), first_out.size(), sink.kept.size(), pass));
    foreach (first_out[i]) begin
      if (i >= sink.kept.size()) break;
      if (sink.kept[i] !== first_out[i]) begin
        int unsigned pixels = cfg.width * cfg.height;
        vtnr_tb_log::error($sformatf(
                           "config %s: output differs in pass %0d, frame %0d x=%0d y=%0d, 0x%04h in pass 0, 0x%04h",
                           cfg.describe(),
                           pass,
                           i / pixels,
                           (i % pixels) % cfg.width,
                           (i % pixels) / cfg.width,
                           first_out[i].data,
                           sink.kept[i].data
                           ));
        break;
      end
    end
    begin
      int unsigned index = 0;
      int unsigned wrong = 0;
      foreach (cfg.slot_base[s])
      for (int unsigned w = 0; w < geom.slot_pages * 128; w++) begin
        longint unsigned addr = cfg.slot_base[s] + longint'(w) * 32;
        logic [AXI_DATA_W-1:0] word = u_mem.read_word(addr);
        if (word !== first_slots[index]) begin
          if (wrong == 0)
            vtnr_tb_log::error($sformatf(
                               "config %s: slot %0d %s at 0x%010h differs in pass %0d",
                               cfg.describe(),
                               s,
                               slot_region(geom, longint'(w) * 32),
                               addr,
                               pass
                               ));
          wrong++;
        end
        index++;
      end
      if (wrong > 1)
        vtnr_tb_log::error($sformatf("%0d slot words differ in pass %0d", wrong, pass));
    end
    vtnr_tb_log::info($sformatf(
                      "pass %0d compared with pass 0: %0d output pixels, %0d slot words, STATUS 0x%02h, READ_ERR 0x%08h",
                      pass,
                      first_out.size(),
                      first_slots.size(),
                      status[6:0],
                      read_err
                      ));
  end
  status_must_set[EV_READ_ERR] = 1'b1;
endtask

// ===========================================================================
// FLUSH and a size change with AWREADY held low
// ===========================================================================

// Once the last beat of a frame is taken, AWREADY is held low for three block
// rows of the old size, FLUSH is written, a new size is committed and the
// next start of frame is presented. The first change keeps the slot bases at
// a smaller size, the second moves them, so that start of frame must also
// wait for the held writes of the old bases.
task automatic test_flush_size_aw_hold();
  vtnr_tb_cfg       sets[3];
  vtnr_motion_scene moving;
  int unsigned      beats;

  reset_block(10);
  sets[0] = motion_set(128, 64, 1'b1);
  sets[1] = sets[0].copy();
  sets[1].width   = 96;
  sets[1].block16 = 1'b0;
  sets[2] = motion_set(112, 80, 1'b1, 1);
  u_mem.set_read_latency(100);
  u_mem.set_ready_percent(80, 100, 80);
  u_mem.set_reorder(1'b1);

  cfg    = sets[0];
  moving = new(cfg.width, cfg.height, cfg.depth_bits());
  moving.set_steps('{5}, '{-3});
  commit_set(cfg);
  for (int change = 1; change < 3; change++) begin
    int unsigned hold = 3 * cfg.block() * cfg.width + 2000;
    int unsigned begun;

    send_frames(moving, 3);
    wait_source_idle();
    u_mem.set_ready_percent(80, 0, 80);
    apb.write(REG_CTRL, CTRL_ENABLE | CTRL_FLUSH);
    cfg = sets[change];
    commit_set(cfg);
    begun  = monitor.frames_begun;
    moving = new(cfg.width, cfg.height, cfg.depth_bits());
    moving.set_steps('{5}, '{-3});
    beats = send_frame(moving);
    repeat (hold) @(posedge clk);

    // start of frame on new bases waits for every write of the old ones
    if (change == 2 && u_mem.write_beats_waiting() != 0 && monitor.frames_begun != begun)
      vtnr_tb_log::error($sformatf(
                         "config %s: start of frame on new slot bases accepted with %0d write beats of the old bases held",
                         cfg.describe(),
                         u_mem.write_beats_waiting()
                         ));
    vtnr_tb_log::info($sformatf(
                      "change %0d: AWREADY low for %0d cycles, %0d write beats wait for their address, %0d reads outstanding, %0d frames begun during the hold",
                      change,
                      hold,
                      u_mem.write_beats_waiting(),
                      u_mem.reads_outstanding(),
                      monitor.frames_begun - begun
                      ));
    u_mem.set_ready_percent(80, 100, 80);
  end
  void'(send_frame(moving));
  void'(send_frame(moving));
endtask

// ===========================================================================
// Write error on a slot with uniform motion
// ===========================================================================

// Writes of frame 4 to strip 1, lines 48 to 63 of its slot fail, so the slot
// is failed from block row 3. Frame 5 reads those rows of its reference 1 as
// failed reads, loses v1 in the blocks whose band lines or fine window reach
// them and finds no flags in field rows 3 on. Its composed vectors are read
// from DRAM and compared with the model.
task automatic test_write_error_motion();
  longint unsigned       low;
  longint unsigned       high;
  logic            [1:0] resp = (seed % 2 == 1) ? 2'b10 : 2'b11;
  vtnr_motion_scene      moving;
  vtnr_model_frame       frame;
  int unsigned           lost = 0;

  reset_block(10);
  cfg    = motion_set(96, 96, 1'b1);
  moving = new(cfg.width, cfg.height, cfg.depth_bits());
  moving.set_steps('{8}, '{4});
  moving.speckle_percent = 5;
  random_memory();
  scoreboard.keep = 1'b1;
  apb.write(REG_IRQ_ENABLE, 32'h1 << EV_WRITE_ERR);
  commit_set(cfg);
  send_frames(moving, 4);
  wait_quiet();

  strip_range(cfg, 4, 1, 48, low, high);
  u_mem.add_error_range(1'b1, low, high, resp);
  model.add_write_error(low, high, int'(resp));
  vtnr_tb_log::info($sformatf("writes to [0x%010h, 0x%010h) answer %0d", low, high, resp));
  send_frames(moving, 2);
  wait_source_idle();
  while (scoreboard.frames_compared < 6) @(posedge clk);
  wait_quiet();

  frame = kept_frame(5);
  if (frame != null) begin
    foreach (frame.v1_lost[b]) lost += frame.v1_lost[b];
    if (!frame.read_failed[0]) vtnr_tb_log::error("the model does not exclude index 0 of frame 5");
    if (lost == 0) vtnr_tb_log::error("frame 5 lost no v1, the failed rows were not reached");
    vtnr_tb_log::info($sformatf(
                      "frame 5: %0d blocks lost v1, index 0 excluded from block %0d, %0d composed vectors compared in DRAM",
                      lost,
                      frame.read_fail_block[0],
                      check_composed(frame, "write error motion")));
  end
  apb.check(REG_WRITE_ERR, {9'b0, 3'd4, resp, 2'd0, 16'd4}, 32'h007C_FFFF, "record of frame 4");
  status_must_set[EV_WRITE_ERR] = 1'b1;
  send_frames(moving, 2);
endtask

// ===========================================================================
// Dispatch
// ===========================================================================

task automatic run_review_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "history_drop":       test_history_drop();
    "read_error_timing":  test_read_error_timing();
    "flush_size_aw_hold": test_flush_size_aw_hold();
    "write_error_motion": test_write_error_motion();
    default:              known = 1'b0;
  endcase
endtask
