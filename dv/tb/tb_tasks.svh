// =============================================================================
// tb_tasks.svh : reset, programming, traffic and end-of-run checks
// =============================================================================

// ===========================================================================
// Reset
// ===========================================================================

// The model and the checkers are cleared one edge after the reset is
// asserted, so a beat taken at the asserting edge still reaches the model.
task automatic reset_block(int cycles, bit keep_source = 1'b0);
  @(posedge clk);
  rst_n <= 1'b0;
  if (!keep_source) source.abort();
  @(posedge clk);
  model.reset();
  monitor.reset();
  scoreboard.reset();
  sink.reset();
  perf.reset();
  scoreboard.clear_events();
  reset_unit_waits();
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
endtask

// ===========================================================================
// Registers
// ===========================================================================

// With the filter forced on, sets that were built without randomize() take
// it as well.
task automatic program_set(vtnr_tb_cfg cfg);
  if (vtnr_tb_cfg::spatial_mode == SPATIAL_ON) cfg.sp_enable = 1'b1;
  apb.write(REG_SIZE, cfg.size_word());
  apb.write(REG_FORMAT, cfg.format_word());
  apb.write(REG_FILTER, cfg.filter_word());
  apb.write(REG_BLEND, cfg.blend_word());
  apb.write(REG_SPATIAL, cfg.spatial_word());
  apb.write(REG_SPATIAL_EDGE, cfg.spatial_edge_word());
  for (int i = 0; i < NUM_SLOTS; i++) begin
    apb.write(REG_SLOT_BASE + 12'(8 * i), {cfg.slot_base[i][31:12], 12'h0});
    apb.write(REG_SLOT_BASE + 12'(8 * i + 4), {24'h0, cfg.slot_base[i][39:32]});
  end
endtask

task automatic commit_set(vtnr_tb_cfg cfg, bit enable = 1'b1);
  program_set(cfg);
  apb.write(REG_CTRL, (enable ? CTRL_ENABLE : 32'h0) | CTRL_COMMIT);
  vtnr_tb_log::info($sformatf("commit %s", cfg.describe()));
endtask

function automatic vtnr_tb_cfg random_set(int unsigned area);
  vtnr_tb_cfg cfg = new();
  cfg.area = area;
  if (!cfg.randomize()) vtnr_tb_log::error("register set randomization failed");
  return cfg;
endfunction

// ===========================================================================
// Traffic
// ===========================================================================

function automatic int unsigned send_frame(vtnr_scene scene, shape_e shape = SHAPE_NORMAL);
  pix_array_t  pix = scene.next_frame();
  int          where;
  beat_queue_t beats = vtnr_scene::build(pix, scene.width, scene.height, shape, where);
  source.push(beats);
  if (shape != SHAPE_NORMAL)
    vtnr_tb_log::info($sformatf(
                      "frame %0d of the scene sent as %s (at %0d), %0d beats",
                      scene.frame_index - 1,
                      shape.name(),
                      where,
                      beats.size()
                      ));
  return beats.size();
endfunction

task automatic send_frames(vtnr_scene scene, int count);
  repeat (count) void'(send_frame(scene));
endtask

// waits until the source holds at most `beats` beats
task automatic wait_queued_below(int unsigned beats);
  while (source.queued() > beats) @(posedge clk);
endtask

task automatic wait_source_idle();
  while (source.busy()) @(posedge clk);
endtask

// Waits until the source is idle, every frame begun has started at the
// output, neither stream has moved for `idle` cycles and the memory has
// answered every burst.
task automatic wait_quiet(int unsigned idle = 4000, int unsigned limit = 500000);
  int unsigned waited = 0;
  while (waited < limit) begin
    longint unsigned last = (sink.last_beat_cycle > monitor.last_beat_cycle) ?
          sink.last_beat_cycle : monitor.last_beat_cycle;
    if (!source.busy() && sink.frames_started >= monitor.frames_begun &&
          s_if.cycle - last >= idle && u_mem.reads_outstanding() == 0 &&
          u_mem.writes_outstanding() == 0)
      return;
    @(posedge clk);
    waited++;
  end
  vtnr_tb_log::error($sformatf("block did not become quiet within %0d cycles", limit));
endtask

// Waits up to `limit` cycles for a read burst to be outstanding.
task automatic wait_reads_in_flight(int unsigned limit = 5000);
  int unsigned reads;
  int unsigned writes;
  for (int unsigned i = 0; i < limit && u_mem.reads_outstanding() == 0; i++) @(posedge clk);
  reads  = u_mem.reads_outstanding();
  writes = u_mem.writes_outstanding();
  vtnr_tb_log::info($sformatf("%0d reads and %0d writes outstanding", reads, writes));
endtask

// memory timing of ordinary runs
function automatic void random_memory();
  u_mem.set_read_latency($urandom_range(10, 200));
  u_mem.set_ready_percent($urandom_range(40, 100), $urandom_range(40, 100), $urandom_range(40, 100
                          ));
  u_mem.set_resp_gap_percent($urandom_range(0, 30), $urandom_range(0, 30));
  u_mem.set_reorder($urandom_range(0, 1));
endfunction

// ===========================================================================
// End of run
// ===========================================================================

task automatic check_irq(string what);
  logic [31:0] status;
  logic [31:0] enables;
  apb.read(REG_STATUS, status);
  apb.read(REG_IRQ_ENABLE, enables);
  repeat (2) @(posedge clk);
  if (irq !== |(status[7:0] & enables[7:0]))
    vtnr_tb_log::error($sformatf(
                       "%s: interrupt %0b with STATUS 0x%02h and IRQ_ENABLE 0x%02h",
                       what,
                       irq,
                       status[7:0],
                       enables[7:0]
                       ));
endtask

// The window holds the bank of the last finished frame once the block is idle.
task automatic check_stats(vtnr_model_frame frame);
  logic [31:0] data;
  int unsigned wrong = 0;
  for (int i = 0; i < 256; i++) begin
    apb.read(REG_STATS + 12'(4 * i), data);
    if (data !== frame.stats[i]) begin
      if (wrong == 0)
        vtnr_tb_log::error($sformatf(
                           "STATS word %0d after frame %0d: expected 0x%08h got 0x%08h",
                           i,
                           frame.frame_num,
                           frame.stats[i],
                           data
                           ));
      wrong++;
    end
  end
  if (wrong > 1) vtnr_tb_log::error($sformatf("%0d STATS words wrong", wrong));
endtask

task automatic finish_run();
  logic [31:0] status;
  logic [31:0] state;

  wait_source_idle();
  monitor.end_of_input();
  while (scoreboard.pending()) @(posedge clk);
  wait_quiet();
  monitor.pop_frames();
  repeat (200) @(posedge clk);

  check_dram_remaining();
  if (truth_x.size() > 0) report_accuracy();

  // registers
  apb.read(REG_STATUS, status);
  begin
    bit [6:0] required = scoreboard.events_seen | status_extra;
    bit [6:0] allowed = required | scoreboard.events_optional;
    if (expect_frames && ((status[6:0] & required) !== required || (status[6:0] & ~allowed) != 0))
      vtnr_tb_log::error($sformatf(
                         "STATUS 0x%02h, expected 0x%02h, optional 0x%02h",
                         status[6:0],
                         required,
                         scoreboard.events_optional
                         ));
  end
  if ((status[6:0] & status_must_set) !== status_must_set)
    vtnr_tb_log::error(
        $sformatf(
        "STATUS 0x%02h lacks bits 0x%02h that the test caused", status[6:0], status_must_set));
  apb.read(REG_STATE, state);
  if (state[31:16] !== 16'(monitor.frames_begun) || state[2:1] !== 2'b00 ||
        state[0] !== expect_active)
    vtnr_tb_log::error($sformatf(
                       {
                         "STATE 0x%08h, expected FRAME_COUNT %0d, no request pending ",
                         "and ACTIVE %0b"
                       },
                       state,
                       monitor.frames_begun,
                       expect_active
                       ));
  check_irq("end of run");
  if (scoreboard.last_compared != null) check_stats(scoreboard.last_compared);

  // memory port
  if (u_mem.protocol_errors() != 0)
    vtnr_tb_log::error($sformatf("memory model saw %0d AXI rule breaks", u_mem.protocol_errors()));
  if (u_mem.max_reads_outstanding() > 32)
    vtnr_tb_log::error($sformatf(
                       "%0d reads outstanding, at most 32 allowed", u_mem.max_reads_outstanding()));
  if (u_mem.max_writes_outstanding() > 16)
    vtnr_tb_log::error(
        $sformatf("%0d writes outstanding, at most 16 allowed", u_mem.max_writes_outstanding()));

  if (expect_frames) scoreboard.final_check();
  else if (scoreboard.out_beats.size() > 0 || sink.pixels_out > 0)
    vtnr_tb_log::error($sformatf("%0d pixels output where none were expected", sink.pixels_out));
  report_rules();

  if (perf.enabled) begin
    int unsigned failures = 0;
    if (perf_inflight_only) perf.report_inflight(perf_label, failures);
    else perf.report(perf_label, perf_judge, failures);
    if (test_name == "throughput") report_unit_waits(perf_label);
    repeat (failures) vtnr_tb_log::target_missed("performance, see the RESULT lines");
  end

  vtnr_tb_log::info($sformatf(
                    {
                      "%0d frames compared, %0d frames failed, %0d DRAM checks, %0d ",
                      "skipped, %0d APB accesses, %0d reads and %0d writes at most ",
                      "outstanding"
                    },
                    scoreboard.frames_compared,
                    scoreboard.frames_failed,
                    dram_frames_checked,
                    dram_frames_skipped,
                    apb.accesses,
                    u_mem.max_reads_outstanding(),
                    u_mem.max_writes_outstanding()
                    ));
  if (vtnr_tb_log::errors == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $display("TEST FAILED %0d errors, %0d missed targets", vtnr_tb_log::errors,
             vtnr_tb_log::missed);
    $fatal(1, "test failed");
  end
endtask
