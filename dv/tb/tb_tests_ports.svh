// =============================================================================
// tb_tests_ports.svh : tests of port-level rules of the stream and memory
// =============================================================================

// ===========================================================================
// Write channel order
// ===========================================================================

// History 5 under the write mode the memory takes from +mem_wmode. Modes 1
// and 3 hold AWREADY until data of the burst has been seen, so they need
// write data that does not wait for its address.
task automatic test_write_modes();
  int mode;
  int aw_percent = $urandom_range(30, 100);
  int w_percent = $urandom_range(30, 100);

  reset_block(10);
  cfg = new();
  if (!cfg.randomize() with {
        size_kind == SIZE_SMALL;
        width <= 128;
        height <= 96;
        hist_depth == 5;
      })
    vtnr_tb_log::error("register set randomization failed");
  scene = new_scene(cfg, SCENE_SPECKLE);
  u_mem.set_read_latency($urandom_range(20, 200));
  u_mem.set_ready_percent($urandom_range(50, 100), aw_percent, w_percent);
  u_mem.set_resp_gap_percent($urandom_range(0, 20), $urandom_range(0, 20));
  u_mem.set_reorder(1'b1);
  commit_set(cfg);
  send_frames(scene, frames_override != 0 ? frames_override : 8);
  wait_source_idle();
  while (scoreboard.pending()) @(posedge clk);
  wait_quiet();

  mode = u_mem.write_mode_of();
  if ((mode == 1 || mode == 3) && u_mem.addresses_after_data() == 0)
    vtnr_tb_log::error($sformatf("write mode %0d took no address behind its data", mode));
  if (u_mem.write_beats_waiting() != 0)
    vtnr_tb_log::error(
        $sformatf("memory holds %0d write beats with no address", u_mem.write_beats_waiting()));
  vtnr_tb_log::info(
      $sformatf(
      "write mode %0d, %0d addresses taken behind their data", mode, u_mem.addresses_after_data()));
endtask

// ===========================================================================
// Read error record
// ===========================================================================

vtnr_model_frame compared_frames[$];

// keeps every frame the scoreboard compares
task automatic collect_compared();
  vtnr_model_frame seen;
  forever begin
    @(posedge clk);
    if (scoreboard.last_compared != null && scoreboard.last_compared != seen) begin
      seen = scoreboard.last_compared;
      compared_frames.push_back(seen);
    end
  end
endtask

// The last tile of frame 1 fails and is read only by frame 2, as its
// reference index 0, at a long read latency. Later frames reuse the context
// tags, so READ_ERR must come from the failed burst itself.
task automatic test_read_error_late();
  vtnr_tb_geom            geom;
  longint unsigned        low;
  longint unsigned        high;
  logic            [ 1:0] resp = (seed % 2 == 1) ? 2'b11 : 2'b10;
  logic            [31:0] read_err;
  vtnr_model_frame        charged;
  int                     ref_index;
  int                     ref_slot;

  reset_block(10);
  cfg = new();
  if (!cfg.randomize() with {
        size_kind == SIZE_SMALL;
        width == 96;
        height == 96;
        block16 == 1;
        hist_depth == 2;
      })
    vtnr_tb_log::error("register set randomization failed");
  geom  = new(cfg.width, cfg.height, cfg.block16);
  scene = new_scene(cfg, SCENE_SMOOTH);
  fork
    collect_compared();
  join_none
  u_mem.set_read_latency(600);
  commit_set(cfg);
  apb.write(REG_IRQ_ENABLE, 32'h1 << EV_READ_ERR);
  send_frames(scene, 2);
  wait_quiet();

  // last tile row of the last strip of frame 1
  low = cfg.slot_base[1] + (longint'(geom.strips - 1) * geom.height_pad + geom.height_pad - 8) * 32;
  high = low + 8 * 32;
  u_mem.add_error_range(1'b0, low, high, resp);
  model.add_read_error(low, high, int'(resp));
  vtnr_tb_log::info($sformatf("reads of [0x%010h, 0x%010h) answer %0d", low, high, resp));
  send_frames(scene, 5);
  wait_source_idle();
  while (scoreboard.pending()) @(posedge clk);
  wait_quiet();

  // the one frame the model charges, and the slot of its reference
  charged   = null;
  ref_index = -1;
  foreach (compared_frames[i]) begin
    for (int k = 0; k < 4; k++) begin
      if (compared_frames[i].read_failed[k]) begin
        if (charged != null)
          vtnr_tb_log::error($sformatf(
                             "model charges frames %0d and %0d, the test expects one",
                             charged.frame_num,
                             compared_frames[i].frame_num
                             ));
        charged   = compared_frames[i];
        ref_index = k;
      end
    end
  end
  if (charged == null) begin
    vtnr_tb_log::error("the model charges no frame with the failed read");
    return;
  end
  ref_slot = -1;
  foreach (compared_frames[i])
    if (compared_frames[i].frame_num == charged.ref_frame[ref_index])
      ref_slot = compared_frames[i].slot;

  apb.read(REG_READ_ERR, read_err);
  if (read_err[15:0] !== 16'(charged.frame_num))
    vtnr_tb_log::error($sformatf("READ_ERR FRAME %0d, model %0d", read_err[15:0], charged.frame_num
                       ));
  if (read_err[17:16] !== 2'(ref_index))
    vtnr_tb_log::error($sformatf("READ_ERR REF %0d, model %0d", read_err[17:16], ref_index));
  if (read_err[19:18] !== resp)
    vtnr_tb_log::error($sformatf("READ_ERR RESP %0d, model %0d", read_err[19:18], resp));
  if (read_err[22:20] !== 3'(ref_slot))
    vtnr_tb_log::error($sformatf("READ_ERR SLOT %0d, model %0d", read_err[22:20], ref_slot));
  apb.check(REG_STATUS, 32'h1 << EV_READ_ERR, 32'h1 << EV_READ_ERR, "READ_ERR bit");
  check_irq("after the late read error");
  status_must_set[EV_READ_ERR] = 1'b1;
  vtnr_tb_log::info($sformatf(
                    "READ_ERR 0x%08h, frame %0d reference %0d slot %0d",
                    read_err,
                    charged.frame_num,
                    ref_index,
                    ref_slot
                    ));
endtask

// ===========================================================================
// Selection
// ===========================================================================

// runs the named test and sets known, or leaves known clear for another name
task automatic run_port_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "write_modes":     test_write_modes();
    "read_error_late": test_read_error_late();
    default: begin
      known = 1'b0;
      run_input_test(name, known);
    end
  endcase
endtask

`include "tb_tests_input.svh"
