// =============================================================================
// tb_checks.svh : port rules, watchdog and DRAM content checks
// =============================================================================

// ===========================================================================
// Port rules
// ===========================================================================

// A rule break is counted per kind and reported once at the end, with the
// first cycle it was seen, to keep a persistent fault from flooding the log.
int unsigned     rule_count              [string];
longint unsigned rule_first              [string];
int unsigned     cycles_out_of_reset = 0;

function automatic void rule(bit ok, string kind);
  if (ok) return;
  if (!rule_count.exists(kind)) begin
    rule_count[kind] = 0;
    rule_first[kind] = s_if.cycle;
    $display("ERROR %0t test=%s seed=%0d: %s (first seen, cycle %0d)", $time, test_name, seed,
             kind, s_if.cycle);
  end
  rule_count[kind]++;
endfunction

bit reset_sampled = 1'b0;

always @(posedge clk) begin
  // The ready outputs and the interrupt come from flip-flops, so they are low
  // from the edge after the one that samples the reset.
  if (reset_sampled) begin
    rule(bready === 1'b0, "BREADY not low in reset");
    rule(rready === 1'b0, "RREADY not low in reset");
    rule(irq === 1'b0, "interrupt not low in reset");
  end
  reset_sampled <= rst_n !== 1'b1;

  if (rst_n !== 1'b1) begin
    cycles_out_of_reset <= 0;
    rule(s_if.tready === 1'b0, "input TREADY not low in reset");
    rule(m_if.tvalid === 1'b0, "output TVALID not low in reset");
    rule(awvalid === 1'b0, "AWVALID not low in reset");
    rule(wvalid === 1'b0, "WVALID not low in reset");
    rule(arvalid === 1'b0, "ARVALID not low in reset");
  end else begin
    cycles_out_of_reset <= cycles_out_of_reset + 1;
    rule(!$isunknown(
         {s_if.tready, m_if.tvalid, awvalid, wvalid, arvalid, bready, rready, irq, apb_if.pready}),
         "valid, ready or interrupt output unknown");
    rule(apb_if.pready === 1'b1, "PREADY low");
    if (cycles_out_of_reset >= 1) begin
      rule(bready === 1'b1, "BREADY low out of reset");
      rule(rready === 1'b1, "RREADY low out of reset");
    end

    if (awvalid === 1'b1) begin
      rule(awsize == 3'd5, "AWSIZE not 5");
      rule(awburst == 2'd1, "AWBURST not INCR");
      rule(awlock == 1'b0 && awcache == 4'b0011 && awprot == 3'b000 && awqos == 4'd0,
           "AWLOCK, AWCACHE, AWPROT or AWQOS not at its fixed value");
      rule(awlen <= 8'd15, "AWLEN above 15");
      rule(awaddr[4:0] == 5'd0, "AWADDR not 32-byte aligned");
      rule(awid <= 4'd2, "AWID outside 0 to 2");
      rule(!$isunknown({awid, awaddr, awlen}), "AW payload unknown");
    end
    if (wvalid === 1'b1) begin
      rule(wstrb == '1, "WSTRB not all ones");
      rule(!$isunknown({wdata, wlast}), "W payload unknown");
    end
    if (arvalid === 1'b1) begin
      rule(arsize == 3'd5, "ARSIZE not 5");
      rule(arburst == 2'd1, "ARBURST not INCR");
      rule(arlock == 1'b0 && arcache == 4'b0011 && arprot == 3'b000 && arqos == 4'd0,
           "ARLOCK, ARCACHE, ARPROT or ARQOS not at its fixed value");
      rule(arlen <= 8'd15, "ARLEN above 15");
      rule(araddr[4:0] == 5'd0, "ARADDR not 32-byte aligned");
      rule(arid <= 4'd5, "ARID outside 0 to 5");
      rule(!$isunknown({arid, araddr, arlen}), "AR payload unknown");
    end
    if (m_if.tvalid === 1'b1) rule(!$isunknown(m_if.tdata), "output TDATA unknown");
  end
end

function automatic void report_rules();
  foreach (rule_count[kind])
  vtnr_tb_log::error(
      $sformatf("%s: %0d cycles, first at cycle %0d", kind, rule_count[kind], rule_first[kind]));
endfunction

// read beats for the performance figures
always @(posedge clk)
  if (rst_n === 1'b1 && rvalid === 1'b1 && rready === 1'b1 && perf != null) perf.read_beat();

// ===========================================================================
// Watchdog
// ===========================================================================

int unsigned stuck_cycles = 0;

function automatic bit work_pending();
  return source.busy() || scoreboard.pending() || monitor.frames_begun > sink.frames_started;
endfunction

always @(posedge clk) begin
  bit progress;
  progress = (s_if.tvalid === 1'b1 && s_if.tready === 1'b1) ||
        (m_if.tvalid === 1'b1 && m_if.tready === 1'b1);
  if (rst_n !== 1'b1 || progress || source == null || !work_pending()) stuck_cycles <= 0;
  else stuck_cycles <= stuck_cycles + 1;

  if (stuck_cycles == watchdog_limit) begin
    vtnr_tb_log::error($sformatf(
                       {
                         "hang: no pixel in or out for %0d cycles, %0d beats queued ",
                         "at the source, %0d frames begun, %0d frames started at the ",
                         "output, %0d model frames waiting, %0d reads and %0d writes ",
                         "outstanding"
                       },
                       watchdog_limit,
                       source.queued(),
                       monitor.frames_begun,
                       sink.frames_started,
                       scoreboard.expected.size(),
                       u_mem.reads_outstanding(),
                       u_mem.writes_outstanding()
                       ));
    report_rules();
    $display("TEST FAILED %0d errors", vtnr_tb_log::errors);
    $fatal(1, "cycle watchdog expired");
  end
end

// A test that waits while no work is pending is outside the count above, so
// a run in which no port moves for QUIET_LIMIT cycles is ended as a hang.
localparam int unsigned QUIET_LIMIT = 1_000_000;

int unsigned quiet_cycles = 0;

always @(posedge clk) begin
  bit moved;
  moved = (s_if.tvalid === 1'b1 && s_if.tready === 1'b1) ||
        (m_if.tvalid === 1'b1 && m_if.tready === 1'b1) ||
        (apb_if.psel === 1'b1 && apb_if.penable === 1'b1 && apb_if.pready === 1'b1) ||
        (awvalid === 1'b1 && awready === 1'b1) || (wvalid === 1'b1 && wready === 1'b1) ||
        (bvalid === 1'b1 && bready === 1'b1) || (arvalid === 1'b1 && arready === 1'b1) ||
        (rvalid === 1'b1 && rready === 1'b1);
  if (moved) quiet_cycles <= 0;
  else quiet_cycles <= quiet_cycles + 1;

  if (quiet_cycles == QUIET_LIMIT) begin
    vtnr_tb_log::error($sformatf(
                       {
                         "hang: no port moved for %0d cycles, %0d beats queued at the ",
                         "source, %0d frames begun, %0d frames started at the output"
                       },
                       QUIET_LIMIT,
                       source == null ? 0 : source.queued(),
                       monitor == null ? 0 : monitor.frames_begun,
                       sink == null ? 0 : sink.frames_started
                       ));
    $display("TEST FAILED %0d errors", vtnr_tb_log::errors);
    $fatal(1, "cycle watchdog expired");
  end
end

// ===========================================================================
// DRAM content
// ===========================================================================

int unsigned dram_frames_checked = 0;
int unsigned dram_frames_skipped = 0;

function automatic shortint unsigned mem_pixel(longint unsigned addr);
  logic [AXI_DATA_W-1:0] word = u_mem.read_word(addr & ~64'd31);
  return word[(addr%32)*8+:16];
endfunction

function automatic logic [7:0] mem_byte(longint unsigned addr);
  logic [AXI_DATA_W-1:0] word = u_mem.read_word(addr & ~64'd31);
  return word[(addr%32)*8+:8];
endfunction

function automatic void check_dram(vtnr_model_frame frame);
  vtnr_model_cfg   cfg = frame.cfg;
  vtnr_tb_geom     geom;
  longint unsigned base;
  longint unsigned dec_base;
  longint unsigned field_base;
  int unsigned     wrong;
  string           first;
  string           where;

  if (cfg == null) begin
    vtnr_tb_log::error($sformatf("model frame %0d has no register set", frame.frame_num));
    return;
  end
  geom = new(cfg.width, cfg.height, cfg.block16);
  base = cfg.slot_base[frame.slot];
  dec_base = base + longint'(geom.frame_pages) * 4096;
  field_base = dec_base + longint'(geom.dec_pages) * 4096;
  where = $sformatf(
      "config %s, frame %0d, slot %0d at 0x%010h",
      vtnr_tb_cfg::describe_model(
          cfg
      ),
      frame.frame_num,
      frame.slot,
      base
  );

  // a failed write leaves its burst unwritten
  if (frame.events[EV_WRITE_ERR] || frame.write_failed) begin
    dram_frames_skipped++;
    vtnr_tb_log::info($sformatf(
                      "DRAM check of frame %0d skipped, it had a failed write", frame.frame_num));
    return;
  end

  if (frame.stored_pix.size() != cfg.width * cfg.height ||
        frame.dec.size() != geom.dec_width * geom.dec_height ||
        frame.field_valid.size() != geom.blocks_x * geom.blocks_y ||
        frame.field_vx.size() != geom.blocks_x * geom.blocks_y ||
        frame.field_vy.size() != geom.blocks_x * geom.blocks_y) begin
    vtnr_tb_log::error(
        $sformatf("model frame %0d arrays do not match its size (%s)", frame.frame_num, where));
    return;
  end

  // frame region, padded to the last block row
  wrong = 0;
  for (int unsigned y = 0; y < geom.blocks_y * geom.block; y++) begin
    for (int unsigned strip = 0; strip < geom.strips; strip++) begin
      longint unsigned                  addr = base + (longint'(strip) * geom.height_pad + y) * 32;
      logic            [AXI_DATA_W-1:0] word = u_mem.read_word(addr);
      for (int unsigned i = 0; i < 16; i++) begin
        int unsigned      x = strip * 16 + i;
        int unsigned      src_x = (x < cfg.width) ? x : cfg.width - 1;
        int unsigned      src_y = (y < cfg.height) ? y : cfg.height - 1;
        shortint unsigned want = frame.stored_pix[src_y*cfg.width+src_x];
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

  // field entries
  wrong = 0;
  for (int unsigned index = 0; index < geom.blocks_x * geom.blocks_y; index++) begin
    longint unsigned       addr = field_base + longint'(index) * 16;
    logic            [7:0] want                                     [16];
    bit              [3:0] valid = frame.field_valid[index];
    bit              [3:0] defined = frame.vectors_to_compare(index);
    foreach (want[b]) want[b] = 8'h0;
    for (int k = 0; k < 4; k++) begin
      want[2*k]   = frame.field_vx[index][k];
      want[2*k+1] = frame.field_vy[index][k];
    end
    want[8] = {4'h0, valid};
    for (int b = 0; b < 16; b++) begin
      logic [7:0] got = mem_byte(addr + b);

      // undefined vectors, those with their valid flag clear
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
  if (truth_x.exists(frame.frame_num)) measure_accuracy(frame, geom, field_base);
  dram_frames_checked++;
endfunction

// A slot is free, with every write of its previous frame answered, when a
// start of frame that uses it is accepted. The previous frame is checked
// then, before the new one writes over it.
task automatic dram_trigger();
  int unsigned handled = 0;
  forever begin
    @(posedge clk);
    if (monitor.frames_begun < handled) handled = monitor.frames_begun;
    while (handled < monitor.frames_begun) begin
      int unsigned number = handled;
      handled++;
      for (int i = scoreboard.dram_pending.size() - 1; i >= 0; i--) begin
        vtnr_model_frame frame = scoreboard.dram_pending[i];
        if (frame.slot == number % NUM_SLOTS && frame.frame_num < number) begin
          check_dram(frame);
          scoreboard.dram_pending.delete(i);
        end
      end
    end
  end
endtask

function automatic void check_dram_remaining();
  while (scoreboard.dram_pending.size() > 0) check_dram(scoreboard.dram_pending.pop_front());
endfunction

// ===========================================================================
// Motion accuracy
// ===========================================================================

// True vector to reference index 0 per frame number, quarter pixels
int          truth_x            [int unsigned];
int          truth_y            [int unsigned];
int unsigned accuracy_blocks    = 0;
int unsigned accuracy_hits      = 0;
int unsigned accuracy_edge      = 0;
int unsigned accuracy_edge_hits = 0;
int unsigned accuracy_flat      = 0;
int unsigned accuracy_model     = 0;

// Reads vector index 0 of every entry from DRAM. A block counts when its
// mean absolute deviation reaches 8 x 2^(D-8) and the true displaced block,
// with the interpolation samples, lies inside the frame. Textured blocks that
// match against clamped samples are counted apart and only reported.
function automatic void measure_accuracy(vtnr_model_frame frame, vtnr_tb_geom geom,
                                         longint unsigned field_base);
  vtnr_model_cfg cfg = frame.cfg;
  int            block = int'(geom.block);
  int            width = int'(cfg.width);
  int            height = int'(cfg.height);
  int            true_x = truth_x[frame.frame_num];
  int            true_y = truth_y[frame.frame_num];
  longint        threshold = longint'(8) << (vtnr_model::depth_bits(cfg.depth_code) - 8);

  for (int by = 0; by < int'(geom.blocks_y); by++) begin
    for (int bx = 0; bx < int'(geom.blocks_x); bx++) begin
      longint unsigned addr = field_base + longint'(by * geom.blocks_x + bx) * 16;
      logic      [7:0] flags = mem_byte(addr + 8);
      int              got_x = int'($signed(mem_byte(addr)));
      int              got_y = int'($signed(mem_byte(addr + 1)));
      longint          sum = 0;
      longint          dev = 0;
      int              mean;
      bit              interior;
      bit              hit;

      // statistics of the block as in the specification, edge replicated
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
      if (dev < threshold * block * block) begin
        accuracy_flat++;
        continue;
      end

      interior = (bx + 1) * block <= width && (by + 1) * block <= height &&
          bx * block + (true_x >>> 2) >= 0 && by * block + (true_y >>> 2) >= 0 &&
          (bx + 1) * block + (true_x >>> 2) < width && (by + 1) * block + (true_y >>> 2) < height;
      hit = flags[0] && near_vector(got_x, got_y, true_x, true_y);
      if (interior) begin
        int index = by * int'(geom.blocks_x) + bx;
        accuracy_blocks++;
        if (frame.field_valid[index][0] &&
            near_vector(int'($signed(frame.field_vx[index][0])),
                        int'($signed(frame.field_vy[index][0])), true_x, true_y))
          accuracy_model++;
        if (hit) accuracy_hits++;
        else
          vtnr_tb_log::debug($sformatf(
                             "frame %0d block %0d,%0d vector %0d,%0d flag %0b, model %0d,%0d, true %0d,%0d",
                             frame.frame_num,
                             bx,
                             by,
                             got_x,
                             got_y,
                             flags[0],
                             int'($signed(frame.field_vx[index][0])),
                             int'($signed(frame.field_vy[index][0])),
                             true_x,
                             true_y
                             ));
      end else begin
        accuracy_edge++;
        if (hit) accuracy_edge_hits++;
      end
    end
  end
endfunction

// both components within one quarter pixel
function automatic bit near_vector(int got_x, int got_y, int want_x, int want_y);
  return got_x - want_x >= -1 && got_x - want_x <= 1 && got_y - want_y >= -1 &&
      got_y - want_y <= 1;
endfunction

function automatic int clamp_int(int value, int low, int high);
  return (value < low) ? low : (value > high) ? high : value;
endfunction
