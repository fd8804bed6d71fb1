// =============================================================================
// tb_tests_trace.svh : register strobes, interrupt timing, commit limits
// =============================================================================

// ===========================================================================
// Byte strobes, address bits and failed writes
// ===========================================================================

// Reads every mapped register and the statistics words that can be non-zero.
task automatic trace_register_image(output logic [31:0] image[$], output logic [11:0] addrs[$]);
  logic [31:0] data;
  image = {};
  addrs = {};
  for (int word = 0; word < 14; word++) addrs.push_back(12'(4 * word));
  for (int word = 0; word < 2 * NUM_SLOTS; word++) addrs.push_back(REG_SLOT_BASE + 12'(4 * word));
  for (int word = 0; word <= 70; word++) addrs.push_back(REG_STATS + 12'(4 * word));
  foreach (addrs[i]) begin
    apb.read(addrs[i], data);
    image.push_back(data);
  end
endtask

task automatic test_trace_apb_strobes();
  logic [31:0] status;
  logic [31:0] old_image[$];
  logic [31:0] new_image[$];
  logic [11:0] addrs [$];
  logic [11:0] unused[$];

  reset_block(10);
  cfg = small_set();
  scene = new_scene(cfg, SCENE_SMOOTH);

  // IRQ_ENABLE and slot bases, byte by byte
  apb.write(REG_IRQ_ENABLE, 32'h7F, 4'b0000);
  apb.check(REG_IRQ_ENABLE, 32'h0, 32'hFFFF_FFFF, "IRQ_ENABLE after a write with no strobe");
  apb.write(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'b1110);
  apb.check(REG_IRQ_ENABLE, 32'h0, 32'hFFFF_FFFF, "IRQ_ENABLE after a write of bytes 1 to 3");
  apb.write(REG_IRQ_ENABLE, 32'h7F, 4'b0001);
  apb.check(REG_IRQ_ENABLE, 32'h7F, 32'hFFFF_FFFF, "IRQ_ENABLE after a write of byte 0");
  apb.write(REG_IRQ_ENABLE, 32'h0, 4'b1110);
  apb.check(REG_IRQ_ENABLE, 32'h7F, 32'hFFFF_FFFF, "IRQ_ENABLE after a zero write of bytes 1 to 3");
  apb.write(REG_IRQ_ENABLE, 32'h0);
  apb.write(REG_SLOT_BASE + 12'h028, 32'hFFFF_FFFF, 4'b0001);
  apb.check(REG_SLOT_BASE + 12'h028, 32'h0, 32'hFFFF_FFFF, "SLOT5_LO after a write of byte 0");
  apb.write(REG_SLOT_BASE + 12'h028, 32'hFFFF_FFFF, 4'b0100);
  apb.check(REG_SLOT_BASE + 12'h028, 32'h00FF_0000, 32'hFFFF_FFFF, "SLOT5_LO after byte 2");
  apb.write(REG_SLOT_BASE + 12'h02C, 32'hFFFF_FFFF, 4'b1110);
  apb.check(REG_SLOT_BASE + 12'h02C, 32'h0, 32'hFFFF_FFFF, "SLOT5_HI after bytes 1 to 3");
  apb.write(REG_SLOT_BASE + 12'h02C, 32'hFFFF_FFFF, 4'b0001);
  apb.check(REG_SLOT_BASE + 12'h02C, 32'hFF, 32'hFFFF_FFFF, "SLOT5_HI after byte 0");

  // spatial fields, byte by byte
  apb.write(REG_SPATIAL, 32'hFFFF_FFFF, 4'b1010);
  apb.check(REG_SPATIAL, 32'h0100_0000, 32'hFFFF_FFFF, "SPATIAL after a write of bytes 1 and 3");
  apb.write(REG_SPATIAL, 32'h0000_0001, 4'b0001);
  apb.write(REG_SPATIAL, 32'h0080_0000, 4'b0100);
  apb.check(REG_SPATIAL, 32'h0180_0001, 32'hFFFF_FFFF, "SPATIAL after bytes 0 and 2");
  apb.write(REG_SPATIAL_EDGE, 32'hFFFF_FFFF, 4'b1000);
  apb.check(REG_SPATIAL_EDGE, 32'h0010_0040, 32'hFFFF_FFFF, "SPATIAL_EDGE after byte 3");
  apb.write(REG_SPATIAL_EDGE, 32'h00AB_CDEF, 4'b0110);
  apb.check(REG_SPATIAL_EDGE, 32'h00AB_CD40, 32'hFFFF_FFFF, "SPATIAL_EDGE after bytes 1 and 2");
  apb.write(REG_SPATIAL_EDGE | 12'h2, 32'h0010_0040);
  apb.write(REG_SPATIAL | 12'h1, 32'h0100_0000);
  apb.check(REG_SPATIAL, 32'h0100_0000, 32'hFFFF_FFFF, "SPATIAL written at offset 0x031");

  // address bits 1:0 ignored by writes
  apb.write(REG_BLEND | 12'h3, 32'h0000_0080);
  apb.check(REG_BLEND, 32'h0000_0080, 32'hFFFF_FFFF, "BLEND written at offset 0x02F");
  apb.write(REG_FILTER | 12'h1, 32'h0011_2233);
  apb.check(REG_FILTER, 32'h0011_2233, 32'hFFFF_FFFF, "FILTER written at offset 0x029");

  // ENABLE, COMMIT and FLUSH sit in byte 0
  apb.write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT | CTRL_FLUSH, 4'b0000);
  apb.check(REG_CTRL, 32'h0, 32'hFFFF_FFFF, "CTRL after a write with no strobe");
  apb.write(REG_CTRL, 32'hFFFF_FFFF, 4'b1110);
  apb.check(REG_CTRL, 32'h0, 32'hFFFF_FFFF, "CTRL after a write of bytes 1 to 3");
  apb.check(REG_STATE, 32'h0, 32'h7, "STATE after CTRL writes without byte 0");
  program_set(cfg);
  apb.write(REG_CTRL | 12'h2, CTRL_ENABLE | CTRL_COMMIT, 4'b0001);
  apb.check(REG_CTRL, 32'h3, 32'hFFFF_FFFF, "CTRL written at offset 0x00A with byte 0");

  void'(send_frame(scene));
  wait_quiet();
  apb.read(REG_STATUS, status);
  status &= 32'h7F;
  if (status[EV_FRAME_DONE] !== 1'b1)
    vtnr_tb_log::error($sformatf("STATUS 0x%02h without FRAME_DONE after a frame", status));

  // STATUS clears only through byte 0
  apb.write(REG_STATUS, 32'hFFFF_FFFF, 4'b1110);
  apb.check(REG_STATUS, status, 32'hFFFF_FFFF, "STATUS after a clear of bytes 1 to 3");
  apb.write(REG_STATUS, 32'h7F, 4'b0000);
  apb.check(REG_STATUS, status, 32'hFFFF_FFFF, "STATUS after a clear with no strobe");

  // failed writes change nothing
  trace_register_image(old_image, addrs);
  apb.write(REG_ID, ~ID_VALUE);
  apb.write(REG_VERSION | 12'h2, 32'hFFFF_FFFF);
  apb.write(REG_STATE, 32'hFFFF_FFFF);
  apb.write(REG_READ_ERR, 32'hFFFF_FFFF);
  apb.write(REG_WRITE_ERR | 12'h1, 32'hFFFF_FFFF);
  for (int word = 0; word < 256; word++)
    apb.write(REG_STATS + 12'(4 * word) + 12'($urandom_range(0, 3)), $urandom);
  for (int unsigned addr = 12'h038; addr < 12'h040; addr += 4)
    apb.write(12'(addr) | 12'($urandom_range(0, 3)), 32'hFFFF_FFFF);
  for (int unsigned addr = 12'h070; addr < 12'h400; addr += 4)
    apb.write(12'(addr) | 12'($urandom_range(0, 3)), 32'hFFFF_FFFF);
  trace_register_image(new_image, unused);
  foreach (addrs[i])
    if (new_image[i] !== old_image[i])
      vtnr_tb_log::error($sformatf(
                         "register 0x%03h changed by failed writes: 0x%08h before, 0x%08h after",
                         addrs[i],
                         old_image[i],
                         new_image[i]
                         ));

  apb.write(REG_STATUS, status, 4'b0001);
  apb.check(REG_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS after a clear of byte 0");
  scoreboard.clear_events();
endtask

// ===========================================================================
// Interrupt one cycle after the register
// ===========================================================================

// The register takes the write at the edge that ends the access phase. The
// interrupt must hold its old value for the cycle after that edge and show
// the new one from the next edge on.
task automatic trace_irq_write(logic [11:0] addr, logic [31:0] data, bit level_before, bit level_after,
                               string what);
  bit done = 1'b0;
  fork
    begin
      apb.write(addr, data);
      done = 1'b1;
    end
  join_none
  do @(negedge clk); while (!(apb_if.psel === 1'b1 && apb_if.penable === 1'b1));
  if (irq !== level_before)
    vtnr_tb_log::error($sformatf("%s: interrupt %0b in the access phase, expected %0b", what, irq,
                                 level_before));
  @(negedge clk);
  if (irq !== level_before)
    vtnr_tb_log::error($sformatf(
                       "%s: interrupt %0b in the first cycle after the write, expected %0b",
                       what,
                       irq,
                       level_before
                       ));
  @(negedge clk);
  if (irq !== level_after)
    vtnr_tb_log::error($sformatf(
                       "%s: interrupt %0b in the second cycle after the write, expected %0b",
                       what,
                       irq,
                       level_after
                       ));
  wait (done);
endtask

task automatic test_trace_irq_cycle();
  logic [31:0] status;
  logic [ 6:0] first;

  reset_block(10);
  cfg   = small_set();
  scene = new_scene(cfg, SCENE_SMOOTH);
  commit_set(cfg);
  void'(send_frame(scene));
  wait_quiet();
  apb.read(REG_STATUS, status);
  status &= 32'h7F;
  if (status[EV_FRAME_DONE] !== 1'b1)
    vtnr_tb_log::error($sformatf("STATUS 0x%02h without FRAME_DONE after a frame", status));
  first = 7'h1 << EV_FRAME_DONE;

  // IRQ_ENABLE changes
  trace_irq_write(REG_IRQ_ENABLE, first, 1'b0, 1'b1, "FRAME_DONE enabled");
  trace_irq_write(REG_IRQ_ENABLE, 32'h7F, 1'b1, 1'b1, "every bit enabled");
  trace_irq_write(REG_IRQ_ENABLE, 32'h0, 1'b1, 1'b0, "every bit disabled");
  trace_irq_write(REG_IRQ_ENABLE, ~status & 32'h7F, 1'b0, 1'b0, "only clear bits enabled");
  trace_irq_write(REG_IRQ_ENABLE, status, 1'b0, 1'b1, "every set bit enabled");

  // STATUS clears, the other set bits first
  if ((status & ~32'(first)) != 0)
    trace_irq_write(REG_STATUS, status & ~32'(first), 1'b1, 1'b1, "other STATUS bits cleared");
  trace_irq_write(REG_STATUS, first, 1'b1, 1'b0, "FRAME_DONE cleared");
  apb.check(REG_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS after the clears");
  scoreboard.clear_events();
endtask

// ===========================================================================
// Commit check at its limits
// ===========================================================================

// Sets that are taken with new bases go to an area of their own, so that
// the stored frames of the earlier bases stay intact for the DRAM check.
// Offers one live set with COMMIT and sends one frame of the set that must
// be in effect afterwards. The scoreboard checks the frame against the model,
// so a refused set must leave the previous one in effect, whole.
task automatic trace_commit_probe(vtnr_tb_cfg probe, bit pass, string why,
                                  inout vtnr_tb_cfg active);
  logic [31:0] status;

  vtnr_tb_log::info($sformatf("commit probe %s, %s expected", why, pass ? "taken" : "refused"));
  program_set(probe);
  apb.write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT);
  if (pass) active = probe;
  scene = new_scene(active, SCENE_SMOOTH);
  void'(send_frame(scene));
  wait_quiet();

  apb.read(REG_STATUS, status);
  if (status[EV_CONFIG_ERR] !== !pass)
    vtnr_tb_log::error($sformatf("%s: CONFIG_ERR %0b, expected %0b", why, status[EV_CONFIG_ERR],
                                 !pass));
  if (model.last_commit_refused() !== !pass)
    vtnr_tb_log::error($sformatf("%s: the model %s the commit", why,
                                 model.last_commit_refused() ? "refused" : "took"));
  apb.check(REG_STATE, 32'h1, 32'h7, {why, ": STATE"});
  apb.write(REG_STATUS, 32'h7F);
  scoreboard.clear_events();
endtask

task automatic test_trace_commit_bounds();
  vtnr_tb_cfg  active;
  vtnr_tb_cfg  probe;
  vtnr_tb_geom geom;

  reset_block(10);
  cfg              = small_set();
  cfg.width        = 80;
  cfg.height       = 72;
  cfg.search_range = 8;
  cfg.hist_depth   = 3;
  cfg.weight       = 200;
  cfg.place_slots();
  active = cfg;
  random_memory();
  commit_set(cfg);
  scene = new_scene(active, SCENE_SMOOTH);
  void'(send_frame(scene));
  wait_quiet();
  apb.write(REG_STATUS, 32'h7F);
  scoreboard.clear_events();

  // frame size
  probe = active.copy();
  probe.width = 63;
  probe.place_slots();
  trace_commit_probe(probe, 1'b0, "WIDTH 63", active);
  probe = active.copy();
  probe.height = 63;
  probe.place_slots();
  trace_commit_probe(probe, 1'b0, "HEIGHT 63", active);
  probe = active.copy();
  probe.width = 4097;
  probe.place_slots();
  trace_commit_probe(probe, 1'b0, "WIDTH 4097", active);
  probe = active.copy();
  probe.height = 4097;
  probe.place_slots();
  trace_commit_probe(probe, 1'b0, "HEIGHT 4097", active);
  probe = active.copy();
  probe.width  = 64;
  probe.height = 64;
  probe.area   = 1;
  probe.place_slots();
  trace_commit_probe(probe, 1'b1, "WIDTH and HEIGHT 64", active);

  // search range
  probe = active.copy();
  probe.search_range = 3;
  trace_commit_probe(probe, 1'b0, "RANGE 3", active);
  probe = active.copy();
  probe.search_range = 17;
  trace_commit_probe(probe, 1'b0, "RANGE 17", active);
  probe = active.copy();
  probe.search_range = 4;
  trace_commit_probe(probe, 1'b1, "RANGE 4", active);
  probe = active.copy();
  probe.search_range = 16;
  trace_commit_probe(probe, 1'b1, "RANGE 16", active);

  // history depth
  probe = active.copy();
  probe.hist_depth = 0;
  trace_commit_probe(probe, 1'b0, "HISTORY 0", active);
  probe = active.copy();
  probe.hist_depth = 6;
  trace_commit_probe(probe, 1'b0, "HISTORY 6", active);
  probe = active.copy();
  probe.hist_depth = 1;
  trace_commit_probe(probe, 1'b1, "HISTORY 1", active);
  probe = active.copy();
  probe.hist_depth = 5;
  trace_commit_probe(probe, 1'b1, "HISTORY 5", active);

  // weight
  probe = active.copy();
  probe.weight = 257;
  trace_commit_probe(probe, 1'b0, "WEIGHT 257", active);
  probe = active.copy();
  probe.weight = 256;
  trace_commit_probe(probe, 1'b1, "WEIGHT 256", active);

  // strength
  probe = active.copy();
  probe.sp_enable   = 1'b1;
  probe.sp_strength = 257;
  trace_commit_probe(probe, 1'b0, "STRENGTH 257", active);
  probe = active.copy();
  probe.sp_enable   = 1'b0;
  probe.sp_strength = 511;
  trace_commit_probe(probe, 1'b0, "STRENGTH 511 with the filter off", active);
  probe = active.copy();
  probe.sp_enable   = 1'b1;
  probe.sp_strength = 256;
  trace_commit_probe(probe, 1'b1, "STRENGTH 256", active);
  probe = active.copy();
  probe.sp_enable   = 1'b1;
  probe.sp_strength = 0;
  trace_commit_probe(probe, 1'b1, "STRENGTH 0", active);

  // fields without limits at their extremes
  probe = active.copy();
  probe.sp_enable    = 1'b1;
  probe.sp_strength  = 200;
  probe.sp_threshold = 65535;
  probe.sp_gain      = 255;
  trace_commit_probe(probe, 1'b1, "THRESHOLD 65535 and GAIN 255", active);
  probe = active.copy();
  probe.sp_enable    = 1'b1;
  probe.sp_threshold = 0;
  probe.sp_gain      = 0;
  trace_commit_probe(probe, 1'b1, "THRESHOLD and GAIN 0", active);
  probe = active.copy();
  probe.depth_code   = 3;
  probe.block16      = ~active.block16;
  probe.excl_mult    = 0;
  probe.cut_fraction = 255;
  probe.penalty      = 255;
  probe.area         = 2;
  probe.place_slots();
  trace_commit_probe(probe, 1'b1, "DEPTH 16 bits, EXCL_MULT 0, CUT_FRACTION and PENALTY 255",
                     active);

  // slots that touch are taken, one shared page is refused
  probe      = active.copy();
  probe.area = 3;
  probe.place_slots();
  geom = new(probe.width, probe.height, probe.block16);
  for (int i = 1; i < NUM_SLOTS; i++)
    probe.slot_base[i] = probe.slot_base[0] + longint'(i) * geom.slot_pages * 4096;
  trace_commit_probe(probe, 1'b1, "six slots back to back", active);
  probe = active.copy();
  probe.make_overlap(4, 5);
  trace_commit_probe(probe, 1'b0, "slot 5 one page inside slot 4", active);

  // the same bases overlap once the committed size grows
  probe = active.copy();
  probe.width = active.width + 16;
  trace_commit_probe(probe, 1'b0, "back-to-back slots at a larger WIDTH", active);
endtask

// ===========================================================================
// Selection
// ===========================================================================

// runs the named test and sets known, or leaves known clear for another name
task automatic run_trace_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "trace_apb_strobes":   test_trace_apb_strobes();
    "trace_irq_cycle":     test_trace_irq_cycle();
    "trace_commit_bounds": test_trace_commit_bounds();
    default:               known = 1'b0;
  endcase
endtask
