// =============================================================================
// tb_spatial.sv : unit testbench of vtnr_spatial against the reference model
// =============================================================================

interface spatial_bus (
    input logic clk
);
  import vtnr_pkg::*;

  logic                     rst_n;
  ctx_t [NUM_CTX-1:0]       ctx_table;
  logic                     px_valid;
  logic                     px_ready;
  px_t                      px;
  logic                     m_tvalid;
  logic                     m_tready;
  logic     [  PIXEL_W-1:0] m_tdata;
  logic                     m_tuser;
  logic                     m_tlast;
  logic                     px_sent;
  logic                     frame_sent;
  logic     [    CTX_W-1:0] frame_sent_ctx;
endinterface

module tb_spatial;
  import vtnr_pkg::*;
  import vtnr_model_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned WATCHDOG_CYCLES = 40_000;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned MAX_ERRORS_SHOWN = 12;
  // A run that has gone this far wrong stops, so that a fault that keeps
  // pixels moving ends in a verdict instead of running on.
  localparam int unsigned MAX_ERRORS = 1000;

  typedef enum int {
    CONTENT_BAND,
    CONTENT_STEP,
    CONTENT_LINES,
    CONTENT_EQUAL,
    CONTENT_EXTREME,
    CONTENT_RAMP
  } content_e;

  // ===========================================================================
  // Frame settings
  // ===========================================================================

  class frame_cfg;
    rand int unsigned width;
    rand int unsigned height;
    rand int unsigned strength;
    rand int unsigned threshold;
    rand int unsigned gain;
    rand int unsigned depth;
    rand content_e    content;
    bit               enable;

    // Weighted choices are drawn before each call, with uniform hints that
    // agree with them, so that the solver does not bunch the free values.
    int unsigned      width_pick;
    int unsigned      height_pick;
    int unsigned      strength_pick;
    int unsigned      threshold_pick;
    int unsigned      gain_pick;
    int unsigned      hint_width;
    int unsigned      hint_height;
    int unsigned      hint_strength;
    int unsigned      hint_threshold;
    int unsigned      hint_gain;
    int unsigned      hint_depth;

    int unsigned      max_width = MAX_WIDTH;
    int unsigned      max_height = MAX_HEIGHT;
    int unsigned      enable_percent = 80;

    constraint c_size {
      width inside {[64 : max_width]};
      height inside {[64 : max_height]};
      (width_pick == 0) -> width == 64;
      (width_pick == 1) -> width == max_width;
      (width_pick inside {[2 : 12]}) -> width inside {[65 : 160]};
      (height_pick == 0) -> height == 64;
      (height_pick == 1) -> height == max_height;
      (height_pick inside {[2 : 14]}) -> height inside {[65 : 96]};
    }

    constraint c_settings {
      depth inside {8, 10, 12, 16};
      strength inside {[0 : 256]};
      threshold inside {[0 : 65535]};
      gain inside {[0 : 255]};
      (strength_pick == 0) -> strength == 0;
      (strength_pick inside {[1 : 3]}) -> strength == 256;
      (threshold_pick == 0) -> threshold == 0;
      (threshold_pick == 1) -> threshold == 65535;
      (threshold_pick >= 2) -> threshold < (1 << depth);
      (gain_pick == 0) -> gain == 0;
      (gain_pick == 1) -> gain == 255;
    }

    constraint c_hints {
      soft width == hint_width;
      soft height == hint_height;
      soft strength == hint_strength;
      soft threshold == hint_threshold;
      soft gain == hint_gain;
      soft depth == hint_depth;
    }

    function void pre_randomize();
      int unsigned depths[4] = '{8, 10, 12, 16};
      width_pick     = $urandom_range(0, 15);
      height_pick    = $urandom_range(0, 15);
      strength_pick  = $urandom_range(0, 7);
      threshold_pick = $urandom_range(0, 7);
      gain_pick      = $urandom_range(0, 7);
      hint_width     = width_pick <= 12 ? $urandom_range(65, 160) : $urandom_range(64, max_width);
      hint_height    = height_pick <= 14 ? $urandom_range(65, 96) : $urandom_range(64, max_height);
      hint_depth     = depths[$urandom_range(0, 3)];
      hint_strength  = $urandom_range(0, 256);
      hint_threshold = $urandom_range(0, (1 << hint_depth) - 1) >> $urandom_range(0, 6);
      hint_gain      = $urandom_range(0, 255);
      enable         = $urandom_range(0, 99) < enable_percent;
    endfunction

    function string image();
      return $sformatf(
          "%0dx%0d enable %0d strength %0d threshold %0d gain %0d depth %0d content %s", width,
          height, enable, strength, threshold, gain, depth, content.name());
    endfunction
  endclass

  // ===========================================================================
  // One frame and its expected output
  // ===========================================================================

  class spatial_frame;
    int unsigned      id;
    int unsigned      ctx;
    frame_cfg         cfg;
    spatial_frame     earlier;  // frame started before this one, none after reset
    shortint unsigned pixels    [];
    shortint unsigned expected  [];
    byte unsigned     direction [];
    shortint unsigned weight    [];
    int unsigned      accepted;
    int unsigned      sent;
    longint unsigned  first_accept_cycle;
    longint unsigned  last_accept_cycle;
    longint unsigned  last_sent_cycle;

    function new(int unsigned id, frame_cfg cfg);
      this.id  = id;
      this.cfg = cfg;
      accepted = 0;
      sent     = 0;
    endfunction

    function int unsigned size();
      return cfg.width * cfg.height;
    endfunction

    function bit done();
      return sent == size();
    endfunction

    // content, drawn per pixel with $urandom
    function void fill();
      int unsigned full = (1 << cfg.depth) - 1;
      int unsigned level = $urandom_range(0, full);
      int unsigned other = $urandom_range(0, full);
      int unsigned noise = $urandom_range(0, 3) == 0 ? 0 : (full >> $urandom_range(2, 7));
      int          slope_x = $urandom_range(0, 8) - 4;
      int          slope_y = $urandom_range(0, 8) - 4;
      int          side = $urandom_range(0, 3);
      int          at = $urandom_range(2, 62);
      int          value;

      pixels = new[size()];
      for (int y = 0; y < int'(cfg.height); y++) begin
        for (int x = 0; x < int'(cfg.width); x++) begin
          case (cfg.content)
            CONTENT_STEP: value = step_side(side, x, y, at) ? other : level;
            CONTENT_LINES: value = on_line(x, y, cfg.width, cfg.height) ? other : level;
            CONTENT_EQUAL: value = level;
            CONTENT_EXTREME: value = $urandom_range(0, 1) ? full : 0;
            CONTENT_RAMP: value = int'(level) + slope_x * x + slope_y * y;
            default: value = level;
          endcase
          if (cfg.content != CONTENT_EQUAL && cfg.content != CONTENT_EXTREME && noise != 0)
            value += int'($urandom_range(0, 2 * noise)) - int'(noise);
          if (value < 0) value = 0;
          if (value > int'(full)) value = full;
          pixels[y*cfg.width+x] = shortint'(value);
        end
      end
    endfunction

    static function bit step_side(int side, int x, int y, int at);
      case (side)
        0: return x >= at;
        1: return y >= at;
        2: return x + y >= 2 * at;
        default: return x - y >= at - 32;
      endcase
    endfunction

    // one-pixel lines at 0, 45, 90 and 135 degrees, one in each quadrant
    static function bit on_line(int x, int y, int width, int height);
      int half_x = width / 2;
      int half_y = height / 2;
      if (y < half_y && x < half_x) return y == half_y / 2;
      if (y < half_y) return x - half_x + y == half_y - 1;
      if (x < half_x) return x == half_x / 2;
      return x - half_x == y - half_y;
    endfunction

    // expected output from the reference model, the input when disabled
    function void predict();
      vtnr_model::spatial_t result;

      expected  = new[size()];
      direction = new[size()];
      weight    = new[size()];
      for (int y = 0; y < int'(cfg.height); y++) begin
        for (int x = 0; x < int'(cfg.width); x++) begin
          result = vtnr_model::spatial_pixel(pixels, cfg.width, cfg.height, x, y, cfg.strength,
                                             cfg.threshold, cfg.gain);
          direction[y*cfg.width+x] = byte'(result.direction);
          weight[y*cfg.width+x]    = shortint'(result.weight);
          expected[y*cfg.width+x]  = cfg.enable ? shortint'(result.value) : pixels[y*cfg.width+x];
        end
      end
    endfunction
  endclass

  // ===========================================================================
  // Cover points
  // ===========================================================================

  class spatial_coverage;
    int unsigned direction;
    int unsigned weight;
    int unsigned column;
    int unsigned line;
    int unsigned strength;
    int unsigned threshold;
    int unsigned gain;
    bit          enable;
    int unsigned entry;

    covergroup cg_spatial_pixel;
      cp_direction: coverpoint direction {
        bins horizontal = {0}; bins rising = {1}; bins vertical = {2}; bins falling = {3};
      }
      cp_weight: coverpoint weight {bins zero = {0}; bins between = {[1 : 255]}; bins full = {256};}
      cp_column: coverpoint column {
        bins first = {0}; bins second = {1}; bins inner = {2}; bins second_last = {3};
        bins last = {4};
      }
      cp_line: coverpoint line {
        bins first = {0}; bins second = {1}; bins inner = {2}; bins second_last = {3};
        bins last = {4};
      }
      x_direction_weight: cross cp_direction, cp_weight;
      x_column_line: cross cp_column, cp_line;
    endgroup

    // entry: 0 first after reset or idle, 1 overlapping the earlier frame's
    // last lines, 2 after a change of enable or width, 3 behind an equal
    // frame already sent
    covergroup cg_spatial_frame;
      cp_strength: coverpoint strength {
        bins zero = {0}; bins between = {[1 : 255]}; bins full = {256};
      }
      cp_threshold: coverpoint threshold {
        bins zero = {0}; bins between = {[1 : 65534]}; bins largest = {65535};
      }
      cp_gain: coverpoint gain {bins zero = {0}; bins between = {[1 : 254]}; bins largest = {255};}
      cp_enable: coverpoint enable {bins off = {0}; bins on = {1};}
      cp_entry: coverpoint entry {
        bins idle = {0}; bins overlap = {1}; bins after_change = {2}; bins behind_equal = {3};
      }
    endgroup

    function new();
      cg_spatial_pixel = new();
      cg_spatial_frame = new();
    endfunction

    static function int unsigned edge_class(int unsigned at, int unsigned size);
      if (at == 0) return 0;
      if (at == 1) return 1;
      if (at == size - 1) return 4;
      if (at == size - 2) return 3;
      return 2;
    endfunction

    function void sample_pixel(spatial_frame f, int unsigned index);
      direction = f.direction[index];
      weight    = f.weight[index];
      column    = edge_class(index % f.cfg.width, f.cfg.width);
      line      = edge_class(index / f.cfg.width, f.cfg.height);
      cg_spatial_pixel.sample();
    endfunction

    function void sample_frame(spatial_frame f, int unsigned how);
      strength  = f.cfg.strength;
      threshold = f.cfg.threshold;
      gain      = f.cfg.gain;
      enable    = f.cfg.enable;
      entry     = how;
      cg_spatial_frame.sample();
    endfunction
  endclass

  // ===========================================================================
  // Environment
  // ===========================================================================

  class spatial_env;
    virtual spatial_bus   vif;
    spatial_coverage      cov;
    string                test;
    int unsigned          seed;
    int unsigned          errors;

    // stimulus
    spatial_frame         plan         [$];  // frames not yet started
    spatial_frame         live         [$];  // started, not yet sent in full
    spatial_frame         front;  // frame at the input
    int unsigned          next_id;
    int unsigned          valid_percent;
    int unsigned          ready_percent;
    int unsigned          hold_percent_mille;  // per mille of cycles that start a long hold
    int unsigned          idle_between;  // cycles of idle input between frames, at most
    int unsigned          idle_fixed;  // or exactly, when not zero
    int unsigned          hold_left;
    int unsigned          idle_left;
    bit                   presenting;
    bit                   ctx_busy     [NUM_CTX];
    int unsigned          release_ctx  [$];

    // resets
    int unsigned          reset_left;
    int unsigned          resets_per_kind;
    int unsigned          resets_of_kind [3];
    int unsigned          resets_done;
    bit                   complete_before_next;

    // monitor state
    longint unsigned      cycle;
    longint unsigned      last_progress;
    bit                   prev_stalled;
    logic [PIXEL_W+1:0]   prev_payload;
    bit                   prev_sent;
    bit                   prev_sent_last;
    int unsigned          prev_sent_ctx;
    logic [PIXEL_W+2:0]   edge_outputs;  // o_m_* just after the last rising edge
    int unsigned          pixels_checked;
    int unsigned          frames_checked;
    int unsigned          bypass_cycles;
    int unsigned          overlaps;
    int unsigned          long_holds;
    int unsigned          longest_completion;

    // boundary measurement, input always valid and output always ready
    longint unsigned      first_in_cycle;
    longint unsigned      last_in_cycle;
    longint unsigned      first_out_cycle;
    longint unsigned      last_out_cycle;
    longint unsigned      in_count;
    longint unsigned      out_count;
    int unsigned          measured_from;  // first frame of the measured run
    int unsigned          longest_entry;

    function new(virtual spatial_bus bus);
      vif                = bus;
      cov                = new();
      errors             = 0;
      next_id            = 0;
      valid_percent      = 80;
      ready_percent      = 70;
      hold_percent_mille = 1;
      idle_between       = 0;
      idle_fixed         = 0;
      hold_left          = 0;
      idle_left          = 0;
      presenting         = 1'b0;
      reset_left         = RESET_CYCLES;
      resets_per_kind    = 0;
      resets_done        = 0;
      resets_of_kind     = '{0, 0, 0};
      complete_before_next = 1'b0;
      cycle              = 0;
      last_progress      = 0;
      prev_stalled       = 1'b0;
      prev_sent          = 1'b0;
      prev_sent_last     = 1'b0;
      pixels_checked     = 0;
      frames_checked     = 0;
      bypass_cycles      = 0;
      overlaps           = 0;
      long_holds         = 0;
      longest_completion = 0;
      in_count           = 0;
      out_count          = 0;
      measured_from      = 0;
      longest_entry      = 0;
      foreach (ctx_busy[c]) ctx_busy[c] = 1'b0;
    endfunction

    function void error(string what);
      errors++;
      if (errors <= MAX_ERRORS_SHOWN)
        $display("ERROR %s seed %0d cycle %0d: %s", test, seed, cycle, what);
      if (errors >= MAX_ERRORS) begin
        $display("TEST FAILED %0d errors, stopped at cycle %0d", errors, cycle);
        $fatal(1, "error limit reached");
      end
    endfunction

    // ------------------------------------------------------------------------
    // Plan
    // ------------------------------------------------------------------------

    function spatial_frame add(frame_cfg cfg);
      spatial_frame f = new(next_id, cfg);
      next_id++;
      f.fill();
      f.predict();
      plan.push_back(f);
      return f;
    endfunction

    function frame_cfg random_cfg();
      frame_cfg cfg = new();
      if (!cfg.randomize()) $fatal(1, "frame settings randomization failed");
      return cfg;
    endfunction

    function frame_cfg fixed_cfg(int unsigned width, int unsigned height, bit enable,
                                 int unsigned strength, int unsigned threshold,
                                 int unsigned gain, int unsigned depth, content_e content);
      frame_cfg cfg = new();
      cfg.width     = width;
      cfg.height    = height;
      cfg.enable    = enable;
      cfg.strength  = strength;
      cfg.threshold = threshold;
      cfg.gain      = gain;
      cfg.depth     = depth;
      cfg.content   = content;
      return cfg;
    endfunction

    // ------------------------------------------------------------------------
    // Context table
    // ------------------------------------------------------------------------

    // An entry not held by a frame carries random settings, so a read of a
    // released context shows as a wrong pixel.
    function void scramble(int unsigned c);
      logic [$bits(ctx_t)+31:0] bits;
      for (int i = 0; i < $bits(ctx_t); i += 32) bits[i+:32] = $urandom();
      vif.ctx_table[c] = ctx_t'(bits[$bits(ctx_t)-1:0]);
    endfunction

    function bit claim(spatial_frame f);
      ctx_t entry;
      foreach (ctx_busy[c]) begin
        if (ctx_busy[c]) continue;
        ctx_busy[c]              = 1'b1;
        f.ctx                    = c;
        entry                    = vif.ctx_table[c];
        entry.valid              = 1'b1;
        entry.cfg.width          = DIM_W'(f.cfg.width);
        entry.cfg.height         = DIM_W'(f.cfg.height);
        entry.cfg.depth          = f.cfg.depth == 8 ? DEPTH_8 : f.cfg.depth == 10 ? DEPTH_10 :
            f.cfg.depth == 12 ? DEPTH_12 : DEPTH_16;
        entry.cfg.sp_enable      = f.cfg.enable;
        entry.cfg.sp_strength    = 9'(f.cfg.strength);
        entry.cfg.sp_threshold   = SP_THRESHOLD_W'(f.cfg.threshold);
        entry.cfg.sp_gain        = SP_GAIN_W'(f.cfg.gain);
        vif.ctx_table[c]         = entry;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // ------------------------------------------------------------------------
    // Drive, on the falling edge
    // ------------------------------------------------------------------------

    function void drive();
      int kind;

      edge_outputs = {vif.m_tvalid, vif.m_tdata, vif.m_tuser, vif.m_tlast};

      // A context is released half a cycle after o_frame_sent, so that the
      // design still reads its settings at the edge that samples it.
      while (release_ctx.size() > 0) begin
        ctx_busy[release_ctx[0]] = 1'b0;
        scramble(release_ctx.pop_front());
      end

      // reset, garbage on the inputs
      if (reset_left > 0) begin
        reset_left--;
        vif.rst_n    = 1'b0;
        vif.px_valid = $urandom_range(0, 1);
        vif.px       = px_t'($urandom());
        vif.m_tready = $urandom_range(0, 1);
        if (reset_left == 0) begin
          // a new frame is presented in the first cycle after reset
          vif.rst_n = 1'b1;
          present(1'b1);
        end
        return;
      end

      kind = reset_due();
      if (kind >= 0) begin
        start_reset(kind);
        return;
      end

      // output ready, with holds longer than a line
      if (hold_left > 0) begin
        hold_left--;
        vif.m_tready = 1'b0;
      end else if (hold_percent_mille != 0 && $urandom_range(0, 999) < hold_percent_mille &&
                   live.size() > 0) begin
        hold_left = live[0].cfg.width + $urandom_range(1, 2 * live[0].cfg.width);
        long_holds++;
        vif.m_tready = 1'b0;
      end else begin
        vif.m_tready = $urandom_range(0, 99) < ready_percent;
      end

      // input valid stays with its pixel until taken
      if (!presenting) present(1'b0);
    endfunction

    // next pixel at the input, or none
    function void present(bit force_valid);
      spatial_frame f;

      vif.px_valid = 1'b0;
      vif.px       = px_t'($urandom());
      if (front == null || front.accepted == front.size()) begin
        if (plan.size() == 0) return;
        if (idle_left > 0 && !force_valid) begin
          idle_left--;
          return;
        end
        if (!claim(plan[0])) return;
        if (front != null) front.earlier = null;
        plan[0].earlier = front;
        front = plan.pop_front();
        live.push_back(front);
        idle_left = idle_fixed != 0 ? idle_fixed :
            (idle_between == 0 ? 0 : $urandom_range(0, idle_between));
      end
      if (!force_valid && $urandom_range(0, 99) >= valid_percent) return;
      f            = front;
      vif.px_valid = 1'b1;
      vif.px.ctx   = CTX_W'(f.ctx);
      vif.px.sof   = f.accepted == 0;
      vif.px.eol   = f.accepted % f.cfg.width == f.cfg.width - 1;
      vif.px.eof   = f.accepted == f.size() - 1;
      vif.px.data  = f.pixels[f.accepted];
      presenting   = 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // Resets
    // ------------------------------------------------------------------------

    // kind 0: in mid-frame with lines in the store, 1: while the last lines
    // are completed, 2: during a disabled frame
    function int reset_due();
      if (front == null) return -1;
      if (resets_of_kind[0] < resets_per_kind && front.cfg.enable &&
          front.accepted > 2 * front.cfg.width + 5 && front.accepted < front.size() &&
          $urandom_range(0, 99) == 0)
        return 0;
      if (resets_of_kind[1] < resets_per_kind && live.size() > 0 && live[0].cfg.enable &&
          live[0].accepted == live[0].size() && live[0].sent > 0 && !live[0].done())
        return 1;
      if (resets_of_kind[2] < resets_per_kind && !front.cfg.enable && front.accepted > 10 &&
          front.accepted < front.size())
        return 2;
      return -1;
    endfunction

    function void start_reset(int kind);
      resets_done++;
      resets_of_kind[kind]++;
      $display("reset %0d (kind %0d) at cycle %0d, %0d frames dropped", resets_done, kind, cycle,
               live.size());
      live.delete();
      release_ctx.delete();
      front      = null;
      presenting = 1'b0;
      hold_left  = 0;
      idle_left  = 0;
      foreach (ctx_busy[c]) begin
        ctx_busy[c] = 1'b0;
        scramble(c);
      end
      reset_left   = RESET_CYCLES;
      vif.rst_n    = 1'b0;
      vif.px_valid = $urandom_range(0, 1);
      vif.m_tready = $urandom_range(0, 1);
    endfunction

    // ------------------------------------------------------------------------
    // Sample, on the rising edge
    // ------------------------------------------------------------------------

    // frames leave in order, so the one before is the last to be sent
    function bit all_before_sent(spatial_frame f);
      return f.earlier == null || f.earlier.done();
    endfunction

    function void sample();
      bit                 in_reset = !vif.rst_n;
      bit                 taken_in;
      bit                 taken_out;
      logic [PIXEL_W+1:0] payload;
      spatial_frame       out_frame;

      cycle++;
      payload = {vif.m_tdata, vif.m_tuser, vif.m_tlast};

      // registered reports of the previous cycle
      if (!in_reset) begin
        if (vif.px_sent !== prev_sent)
          error($sformatf("o_px_sent %0d, a pixel was %0staken last cycle", vif.px_sent,
                          prev_sent ? "" : "not "));
        if (vif.frame_sent !== prev_sent_last)
          error($sformatf("o_frame_sent %0d, a frame's last pixel was %0staken last cycle",
                          vif.frame_sent, prev_sent_last ? "" : "not "));
        else if (prev_sent_last && vif.frame_sent_ctx !== CTX_W'(prev_sent_ctx))
          error($sformatf("o_frame_sent_ctx %0d, expected %0d", vif.frame_sent_ctx, prev_sent_ctx));
      end
      if (vif.frame_sent && !in_reset) release_ctx.push_back(vif.frame_sent_ctx);

      if (in_reset) begin
        if (vif.m_tvalid !== 1'b0) error("o_m_tvalid high in reset");
        if (vif.px_ready !== 1'b0) error("o_px_ready high in reset");
        prev_stalled   = 1'b0;
        prev_sent      = 1'b0;
        prev_sent_last = 1'b0;
        last_progress  = cycle;
        return;
      end

      // output rules
      if (prev_stalled) begin
        if (vif.m_tvalid !== 1'b1) error("o_m_tvalid fell before the pixel was taken");
        else if (payload !== prev_payload)
          error($sformatf("payload changed before it was taken: %h then %h", prev_payload,
                          payload));
      end
      if ($isunknown(vif.m_tvalid) || $isunknown(vif.px_ready))
        error("o_m_tvalid or o_px_ready unknown");

      // with the filter on, the output comes from flip-flops and holds between edges
      if (live.size() > 0 && live[0].cfg.enable && live[0].accepted > 0 &&
          (vif.m_tvalid !== edge_outputs[PIXEL_W+2] ||
           (vif.m_tvalid && payload !== edge_outputs[PIXEL_W+1:0])))
        error($sformatf("frame %0d: o_m_* changed between clock edges, %h then %h", live[0].id,
                        edge_outputs, {vif.m_tvalid, payload}));

      // Pass-through of a disabled frame whose earlier frames are sent. After
      // an enabled frame the first pixel may wait a few cycles, which the
      // entry delay reports.
      if (front != null && !front.cfg.enable && front.accepted < front.size() &&
          all_before_sent(front) && (front.accepted > 0 || front.earlier == null ||
                                     !front.earlier.cfg.enable)) begin
        bypass_cycles++;
        if (vif.m_tvalid !== vif.px_valid || (vif.px_valid && vif.px_ready !== vif.m_tready))
          error($sformatf("frame %0d disabled: o_m_tvalid %0d i_px_valid %0d o_px_ready %0d i_m_tready %0d",
                          front.id, vif.m_tvalid, vif.px_valid, vif.px_ready, vif.m_tready));
        else if (vif.px_valid && payload !== {vif.px.data, vif.px.sof, vif.px.eol})
          error($sformatf("frame %0d disabled: payload %h, input %h", front.id, payload,
                          {vif.px.data, vif.px.sof, vif.px.eol}));
      end

      taken_in  = vif.px_valid && vif.px_ready;
      taken_out = vif.m_tvalid && vif.m_tready;

      // output pixel against the oldest frame not yet sent
      prev_sent      = taken_out;
      prev_sent_last = 1'b0;
      if (taken_out) begin
        out_frame = null;
        foreach (live[i]) begin
          if (!live[i].done()) begin
            out_frame = live[i];
            break;
          end
        end
        if (out_frame == null || out_frame.sent >= out_frame.accepted + (out_frame.cfg.enable ? 0 :
                                                                          taken_in)) begin
          error($sformatf("pixel %h sent with nothing outstanding", payload));
        end else begin
          check_pixel(out_frame, payload);
          if (out_frame.done()) begin
            prev_sent_last = 1'b1;
            prev_sent_ctx  = out_frame.ctx;
            out_frame.last_sent_cycle = cycle;
            frame_sent_done(out_frame);
          end
        end
        if (out_frame != null && out_frame.id >= measured_from) begin
          if (first_out_cycle == 0) first_out_cycle = cycle;
          last_out_cycle = cycle;
          out_count++;
        end
        last_progress = cycle;
      end
      prev_stalled = vif.m_tvalid && !vif.m_tready;
      prev_payload = payload;

      // input pixel
      if (taken_in) begin
        if (front == null || !presenting) begin
          error("input pixel taken while none was presented");
        end else begin
          accept(front);
          if (front.id >= measured_from) begin
            if (first_in_cycle == 0) first_in_cycle = cycle;
            last_in_cycle = cycle;
            in_count++;
          end
        end
        last_progress = cycle;
      end

      // Cycles in which the bench itself holds the output or idles the input
      // are left out of the count, but do not restart it: a unit that never
      // takes a pixel must still trip the watchdog while holds recur.
      if ((hold_left > 0 || idle_left > 0) && last_progress < cycle) last_progress++;
      if (cycle - last_progress > WATCHDOG_CYCLES)
        $fatal(1, "watchdog: no pixel moved for %0d cycles, %0d frames outstanding, %0d planned",
               WATCHDOG_CYCLES, live.size(), plan.size());
    endfunction

    function void accept(spatial_frame f);
      spatial_frame earlier = f.earlier;
      int unsigned  how;
      bit           changed;

      presenting = 1'b0;
      if (f.accepted == 0) begin
        f.first_accept_cycle = cycle;
        changed = earlier != null && (earlier.cfg.enable != f.cfg.enable ||
                                      earlier.cfg.width != f.cfg.width);
        how = earlier == null ? 0 : (changed ? 2 : 3);
        if (earlier != null && !earlier.done()) begin
          how = 1;
          overlaps++;
          if (changed)
            error($sformatf("frame %0d (%s) entered before frame %0d (%s) was sent", f.id,
                            f.cfg.image(), earlier.id, earlier.cfg.image()));
          if (complete_before_next)
            error($sformatf("frame %0d not sent in full after an idle gap before frame %0d",
                            earlier.id, f.id));
        end
        cov.sample_frame(f, how);
      end
      if (f.accepted == 0 && changed && earlier.done() &&
          cycle - earlier.last_sent_cycle > longest_entry)
        longest_entry = cycle - earlier.last_sent_cycle;
      f.accepted++;
      if (f.accepted == f.size()) f.last_accept_cycle = cycle;
    endfunction

    function void check_pixel(spatial_frame f, logic [PIXEL_W+1:0] payload);
      int unsigned        index = f.sent;
      int unsigned        x = index % f.cfg.width;
      int unsigned        y = index / f.cfg.width;
      logic [PIXEL_W+1:0] want = {f.expected[index], index == 0, x == f.cfg.width - 1};

      if (payload !== want)
        error($sformatf(
              "frame %0d (%s) pixel (%0d, %0d): expected data %0d user %0d last %0d, got data %0d user %0d last %0d",
              f.id, f.cfg.image(), x, y, want[PIXEL_W+1:2], want[1], want[0],
              payload[PIXEL_W+1:2], payload[1], payload[0]));
      if (f.cfg.enable) cov.sample_pixel(f, index);
      f.sent++;
      pixels_checked++;
    endfunction

    function void frame_sent_done(spatial_frame f);
      int unsigned completion = f.last_sent_cycle - f.last_accept_cycle;
      frames_checked++;
      if (f.cfg.enable && f == live[0] && completion > longest_completion)
        longest_completion = completion;
      while (live.size() > 0 && live[0].done()) void'(live.pop_front());
    endfunction

    function bit finished();
      return plan.size() == 0 && live.size() == 0 && reset_left == 0;
    endfunction

    function void report();
      $display("RESULT spatial %s seed %0d: %0d frames, %0d pixels checked, %0d cycles", test, seed,
               frames_checked, pixels_checked, cycle);
      $display("RESULT spatial %s: %0d frames entered over the earlier frame's last lines, %0d long output holds, %0d pass-through cycles checked, %0d resets",
               test, overlaps, long_holds, bypass_cycles, resets_done);
      $display("RESULT spatial %s coverage: pixel %0.1f%%, frame %0.1f%%", test,
               cov.cg_spatial_pixel.get_inst_coverage(), cov.cg_spatial_frame.get_inst_coverage());
      if (frames_checked == 0) error("no frame was checked");
      foreach (resets_of_kind[k])
        if (resets_of_kind[k] < resets_per_kind)
          error($sformatf("%0d of %0d resets of kind %0d made", resets_of_kind[k],
                          resets_per_kind, k));
      if (complete_before_next)
        $display("RESULT spatial %s: longest completion after the last input pixel %0d cycles",
                 test, longest_completion);
      if (test == "changes")
        $display("RESULT spatial %s: longest entry after a change of enable or width %0d cycles",
                 test, longest_entry);
    endfunction
  endclass

  // ===========================================================================
  // Clock and design
  // ===========================================================================

  logic clk = 1'b0;

  always #1 clk = ~clk;

  spatial_bus bus (.clk(clk));

  vtnr_spatial u_spatial (
      .i_clk           (clk),
      .i_rst_n         (bus.rst_n),
      .i_ctx_table     (bus.ctx_table),
      .i_px_valid      (bus.px_valid),
      .o_px_ready      (bus.px_ready),
      .i_px            (bus.px),
      .o_m_tvalid      (bus.m_tvalid),
      .i_m_tready      (bus.m_tready),
      .o_m_tdata       (bus.m_tdata),
      .o_m_tuser       (bus.m_tuser),
      .o_m_tlast       (bus.m_tlast),
      .o_px_sent       (bus.px_sent),
      .o_frame_sent    (bus.frame_sent),
      .o_frame_sent_ctx(bus.frame_sent_ctx)
  );

  // ===========================================================================
  // Tests
  // ===========================================================================

  spatial_env env;

  // random frames, gaps, 70% ready and long holds, enable and width changes
  task automatic plan_random(int unsigned frames, bit compact = 1'b0);
    frame_cfg cfg;
    frame_cfg last = null;
    for (int n = 0; n < int'(frames); n++) begin
      cfg = env.random_cfg();
      if (compact) begin
        cfg.width  = 64 + cfg.width % 97;
        cfg.height = 64 + cfg.height % 33;
      end

      // half the frames keep the width and enable of the one before
      if (last != null && $urandom_range(0, 1) == 0) begin
        cfg.width  = last.width;
        cfg.enable = last.enable;
      end

      // every third frame of the reset test is disabled
      if (compact) cfg.enable = n % 3 != 2;
      void'(env.add(cfg));
      if ($test$plusargs("show")) $display("frame %0d: %s", n, cfg.image());
      last = cfg;
    end
  endtask

  // equal width and enable back to back, input always valid, output always ready
  task automatic plan_boundary(int unsigned frames);
    frame_cfg cfg;
    int unsigned width = 0;
    env.valid_percent      = 100;
    env.ready_percent      = 100;
    env.hold_percent_mille = 0;
    void'($value$plusargs("width=%d", width));
    for (int n = 0; n < int'(frames); n++) begin
      cfg = env.random_cfg();
      if (n == 0 && width == 0) width = cfg.width;
      cfg.width  = width;
      cfg.enable = 1'b1;
      void'(env.add(cfg));
    end
  endtask

  // one-pixel lines of 10,000 on 45,000 and the reverse at THRESHOLD 2,000
  task automatic plan_thin();
    int unsigned widths[4] = '{64, 68, 77, MAX_WIDTH};
    spatial_frame f;
    for (int n = 0; n < 8; n++) begin
      f = env.add(env.fixed_cfg(widths[n%4], 64 + 3 * n, 1'b1, n == 6 ? 128 : 256,
                                n == 7 ? 0 : 2000, n == 5 ? 255 : 16, 16, CONTENT_LINES));
      foreach (f.pixels[i])
        f.pixels[i] = spatial_frame::on_line(
            i % f.cfg.width, i / f.cfg.width, f.cfg.width, f.cfg.height) ?
            (n % 2 == 0 ? 10000 : 45000) : (n % 2 == 0 ? 45000 : 10000);
      f.predict();
    end
  endtask

  // every sample equal: zero, full scale and a random level
  task automatic plan_equal();
    int unsigned levels[3] = '{0, 65535, $urandom_range(1, 65534)};
    spatial_frame f;
    for (int n = 0; n < 6; n++) begin
      f = env.add(env.fixed_cfg(n < 3 ? 96 : 130, 65 + n, n != 4, n == 2 ? 0 : 256, n, 255, 16,
                                CONTENT_EQUAL));
      foreach (f.pixels[i]) f.pixels[i] = levels[n%3];
      f.predict();
    end
  endtask

  // enable and width changing between frames, then equal frames after idle gaps
  task automatic plan_changes(int unsigned frames, bit gaps);
    frame_cfg cfg;
    bit enables[8] = '{1, 0, 0, 1, 1, 0, 1, 1};
    int unsigned widths[8] = '{100, 100, 72, 72, 64, 64, 64, 150};
    if (gaps) begin
      env.idle_between         = 0;
      env.idle_fixed           = 4 * MAX_WIDTH + 400;
      env.ready_percent        = 100;
      env.hold_percent_mille   = 0;
      env.complete_before_next = 1'b1;
    end
    for (int n = 0; n < int'(frames); n++) begin
      cfg = env.random_cfg();
      cfg.enable = enables[n%8];
      cfg.width  = widths[n%8];
      void'(env.add(cfg));
    end
  endtask

  // frames at the build's largest height, then at its largest width, the
  // boundary measured over the wide ones
  task automatic plan_full();
    frame_cfg cfg;
    env.valid_percent      = 100;
    env.ready_percent      = 100;
    env.hold_percent_mille = 0;
    env.measured_from      = 1;
    cfg                    = env.random_cfg();
    cfg.width              = 64;
    cfg.height             = MAX_HEIGHT;
    cfg.enable             = 1'b1;
    void'(env.add(cfg));
    for (int n = 0; n < 3; n++) begin
      cfg = env.random_cfg();
      cfg.width  = MAX_WIDTH;
      cfg.height = 64 + n;
      cfg.enable = 1'b1;
      void'(env.add(cfg));
    end
  endtask

  initial begin
    int unsigned seed = 1;
    int unsigned frames = 12;
    string       test = "random";

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("frames=%d", frames));
    process::self().srandom(seed);

    env      = new(bus);
    env.test = test;
    env.seed = seed;
    foreach (bus.ctx_table[c]) env.scramble(c);
    bus.rst_n    = 1'b0;
    bus.px_valid = 1'b0;
    bus.px       = '0;
    bus.m_tready = 1'b0;

    case (test)
      "random": plan_random(frames);
      "boundary": plan_boundary(frames);
      "thin": plan_thin();
      "equal": plan_equal();
      "changes": plan_changes(frames, 1'b0);
      "gaps": plan_changes(frames, 1'b1);
      "full": plan_full();
      "reset": begin
        env.resets_per_kind = 2;
        plan_random(frames, 1'b1);
      end
      default: $fatal(1, "unknown test %s", test);
    endcase
    $display("test %s seed %0d: %0d frames planned, largest %0dx%0d", test, seed, env.plan.size(),
             MAX_WIDTH, MAX_HEIGHT);

    while (!env.finished()) begin
      @(negedge clk);
      env.drive();
      @(posedge clk);
      env.sample();
    end
    repeat (20) begin
      @(negedge clk);
      bus.px_valid = 1'b0;
      bus.m_tready = 1'b1;
      @(posedge clk);
      env.sample();
    end

    env.report();
    if (test == "boundary" || test == "full") begin
      $display("RESULT spatial boundary: input %0d pixels over %0d cycles, output %0d over %0d",
               env.in_count, env.last_in_cycle - env.first_in_cycle + 1, env.out_count,
               env.last_out_cycle - env.first_out_cycle + 1);
      if (env.last_in_cycle - env.first_in_cycle + 1 != env.in_count)
        env.error($sformatf("%0d input cycles lost", env.last_in_cycle - env.first_in_cycle + 1 -
                                                     env.in_count));
      if (env.last_out_cycle - env.first_out_cycle + 1 != env.out_count)
        env.error($sformatf("%0d output cycles lost", env.last_out_cycle - env.first_out_cycle +
                                                      1 - env.out_count));
    end
    if (env.errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED %0d errors", env.errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
