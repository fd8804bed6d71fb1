// =============================================================================
// vtnr_perf_monitor.svh : frame period, line latency and pixels in flight
// =============================================================================

class vtnr_perf_monitor;

  bit              enabled             = 1'b0;
  int unsigned     skip_frames         = 0;  // frames before history is full
  int unsigned     frame_pixels        = 0;
  int unsigned     block               = 16;
  int unsigned     width               = 64;
  real             period_limit        = 1.25;
  int unsigned     inflight_slack      = 2;  // beats held in the input slice

  longint unsigned line_end_cycles[$];
  longint unsigned sof_cycles     [$];
  longint unsigned latency_max         = 0;
  longint unsigned latency_lines       = 0;
  longint unsigned latency_over        = 0;
  longint unsigned read_beats          = 0;
  longint unsigned sof_reads      [$];
  longint unsigned in_pixels           = 0;
  longint unsigned out_pixels          = 0;
  longint unsigned inflight_max        = 0;

  // Cycles in which the source offered a beat that was not taken while the
  // pixels accepted and not sent reached the limit, and cycles the block's
  // own limit signal was asserted, where the testbench can see it
  longint unsigned limit_cycles        = 0;
  longint unsigned limit_signal_cycles = 0;
  bit              limit_signal_seen   = 1'b0;
  int              limit_expect        = -1;  // -1 reported, 0 none allowed, 1 needed
  longint unsigned latency_before      = 0;  // worst line of the earlier release, 0 when none

  function void reset();
    line_end_cycles.delete();
    sof_cycles.delete();
    latency_max   = 0;
    latency_lines = 0;
    latency_over  = 0;
    read_beats    = 0;
    sof_reads.delete();
    in_pixels     = 0;
    out_pixels    = 0;
    inflight_max  = 0;
    limit_cycles  = 0;
    limit_signal_cycles = 0;
  endfunction

  function void configure(int unsigned width, int unsigned height, int unsigned block,
                          int unsigned skip_frames);
    this.width        = width;
    this.block        = block;
    this.frame_pixels = width * height;
    this.skip_frames  = skip_frames;
    enabled           = 1'b1;
  endfunction

  function longint unsigned latency_limit();
    return 2 * block * width + 4096;
  endfunction

  function longint unsigned inflight_limit();
    return latency_limit();
  endfunction

  // ===========================================================================
  // Events
  // ===========================================================================

  function void input_beat(beat_t beat, longint unsigned cycle);
    if (!enabled) return;
    in_pixels++;
    if (beat.last) line_end_cycles.push_back(cycle);
    if (in_pixels > out_pixels && in_pixels - out_pixels > inflight_max)
      inflight_max = in_pixels - out_pixels;
  endfunction

  function void output_beat(beat_t beat, longint unsigned cycle);
    if (!enabled) return;
    out_pixels++;
    if (beat.user) begin
      sof_cycles.push_back(cycle);
      sof_reads.push_back(read_beats);
    end
    if (beat.last && line_end_cycles.size() > 0) begin
      longint unsigned latency = cycle - line_end_cycles.pop_front();
      latency_lines++;
      if (latency > latency_limit()) latency_over++;
      if (latency > latency_max) latency_max = latency;
    end
  endfunction

  // a beat offered and not taken at the input
  function void input_refused();
    if (enabled && in_pixels >= out_pixels + inflight_limit()) limit_cycles++;
  endfunction

  function void limit_signal(bit held);
    limit_signal_seen = 1'b1;
    if (enabled && held) limit_signal_cycles++;
  endfunction

  // R beats taken on the memory port
  function void read_beat();
    if (enabled) read_beats++;
  endfunction

  // ===========================================================================
  // Results
  // ===========================================================================

  function void report(string label, bit judge, output int unsigned failures);
    real period_max = 0.0;
    real period_sum = 0.0;
    int  periods = 0;

    failures = 0;
    for (int i = int'(skip_frames); i + 1 < sof_cycles.size(); i++) begin
      real period = real'(sof_cycles[i+1] - sof_cycles[i]) / real'(frame_pixels);
      period_sum += period;
      periods++;
      if (period > period_max) period_max = period;
    end

    if (periods == 0) begin
      $display("RESULT throughput %s no frame period measured (%0d frames out, %0d skipped) FAIL",
               label, sof_cycles.size(), skip_frames);
      failures++;
    end else begin
      bit    ok = !judge || period_max <= period_limit;
      string verdict = vtnr_tb_log::verdict(judge, ok);
      $display(
          "RESULT throughput %s %.3f cycles/pixel worst, %.3f mean, over %0d periods, limit %.2f %s",
          label, period_max, period_sum / periods, periods, period_limit, verdict);
      if (!ok) failures++;
      report_reads(label);
    end

    if (latency_lines == 0) begin
      $display("RESULT latency %s no line measured FAIL", label);
      failures++;
    end else begin
      bit ok = !judge || latency_max <= latency_limit();
      $display("RESULT latency %s %0d cycles worst over %0d lines, %0d lines over, limit %0d %s",
               label, latency_max, latency_lines, latency_over, latency_limit(),
               vtnr_tb_log::verdict(judge, ok));
      if (!ok) failures++;
      if (latency_before != 0) begin
        ok = latency_max <= latency_before;
        $display("RESULT latency_before %s %0d cycles worst, %0d in release 1.0 %s", label,
                 latency_max, latency_before, vtnr_tb_log::verdict(1'b1, ok));
        if (!ok) failures++;
      end
    end

    report_inflight(label, failures);
  endfunction

  // mean read beats per cycle over the measured periods
  function void report_reads(string label);
    int unsigned     first = skip_frames;
    int unsigned     last = sof_cycles.size() - 1;
    longint unsigned cycles = sof_cycles[last] - sof_cycles[first];
    longint unsigned beats = sof_reads[last] - sof_reads[first];
    $display("RESULT read_beats %s %.3f beats/cycle over %0d periods REPORTED", label,
             real'(beats) / real'(cycles), last - first);
  endfunction

  // Pixels written and not sent stay below the limit, and the input slice
  // holds two more beats.
  function void report_inflight(string label, inout int unsigned failures);
    bit ok = inflight_max <= inflight_limit() + inflight_slack;
    $display("RESULT inflight %s %0d pixels worst, limit %0d plus %0d %s", label, inflight_max,
             inflight_limit(), inflight_slack, vtnr_tb_log::verdict(1'b1, ok));
    if (!ok) failures++;
    report_limit(label, failures);
  endfunction

  function void report_limit(string label, inout int unsigned failures);
    bit    judge = limit_expect >= 0;
    bit    ok = (limit_expect == 0) ? limit_cycles == 0 && limit_signal_cycles == 0 :
                (limit_expect == 1) ? limit_cycles > 0 : 1'b1;
    string signal = limit_signal_seen ? $sformatf("%0d cycles", limit_signal_cycles) : "not probed";
    $display("RESULT limit_hold %s %0d cycles input refused at the limit, limit signal %s, %s %s",
             label, limit_cycles, signal,
             (limit_expect == 0) ? "none expected" : (limit_expect == 1) ? "some expected" :
             "reported", vtnr_tb_log::verdict(judge, ok));
    if (!ok) failures++;
  endfunction

endclass
