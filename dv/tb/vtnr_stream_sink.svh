// =============================================================================
// vtnr_stream_sink.svh : AXI4-Stream video sink with stability checks
// =============================================================================

class vtnr_stream_sink;

  virtual vtnr_axis_if vif;
  vtnr_scoreboard      scoreboard;
  vtnr_perf_monitor    perf;

  int unsigned         ready_percent       = 100;
  bit                  hold                = 1'b0;
  longint unsigned     pixels_out          = 0;
  int unsigned         frames_started      = 0;
  longint unsigned     last_beat_cycle     = 0;

  // accepted beats kept for analysis
  bit                  keep                = 1'b0;
  beat_t               kept           [$];

  bit                  stalled             = 1'b0;
  beat_t               stalled_beat;

  function new(virtual vtnr_axis_if vif, vtnr_scoreboard scoreboard, vtnr_perf_monitor perf);
    this.vif        = vif;
    this.scoreboard = scoreboard;
    this.perf       = perf;
  endfunction

  function void reset();
    frames_started = 0;
    stalled        = 1'b0;
  endfunction

  task run();
    vif.tready <= 1'b0;
    forever begin
      beat_t beat;
      @(posedge vif.clk);
      beat.data = vif.tdata;
      beat.user = vif.tuser;
      beat.last = vif.tlast;

      if (vif.rst_n !== 1'b1) begin
        stalled = 1'b0;
      end else begin
        // payload held while not taken
        if (stalled) begin
          if (vif.tvalid !== 1'b1) vtnr_tb_log::error("output TVALID dropped before TREADY");
          else if (beat !== stalled_beat)
            vtnr_tb_log::error($sformatf(
                               "output payload changed while stalled: 0x%04h/%0b/%0b to 0x%04h/%0b/%0b",
                               stalled_beat.data,
                               stalled_beat.user,
                               stalled_beat.last,
                               beat.data,
                               beat.user,
                               beat.last
                               ));
        end
        if (vif.tvalid === 1'b1 && $isunknown(beat))
          vtnr_tb_log::error("output payload unknown while TVALID is high");

        stalled      = (vif.tvalid === 1'b1) && (vif.tready !== 1'b1);
        stalled_beat = beat;

        if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
          pixels_out++;
          last_beat_cycle = vif.cycle;
          if (beat.user) frames_started++;
          if (keep) kept.push_back(beat);
          scoreboard.output_beat(beat);
          perf.output_beat(beat, vif.cycle);
        end
      end

      vif.tready <= !hold && ($urandom_range(0, 99) < ready_percent);
    end
  endtask

endclass
