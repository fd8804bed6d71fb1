// =============================================================================
// tb_model_accuracy.sv : motion accuracy of the model's search
// =============================================================================

module tb_model_accuracy;
  import vtnr_model_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned SIZE = 128;
  localparam int unsigned WAVES = 24;
  localparam real PI = 3.14159265358979;
  localparam real TARGET = 95.0;

  // shift classes per component
  localparam int CLASS_UNIFORM = 0;
  localparam int CLASS_EDGE = 1;  // near 4c + 2 full pixels
  localparam int CLASS_LIMIT = 2;  // near the search range
  localparam int CLASSES = 3;

  logic        clk = 1'b0;
  int unsigned cycles = 0;
  int unsigned seed = 1;
  real         noise_sigma = 2.0;
  int unsigned penalty = vtnr_pkg::PENALTY_RESET;
  int unsigned columns = 8;
  int unsigned errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // ===========================================================================
  // Phantom
  // ===========================================================================

  real wave_fx    [WAVES];
  real wave_fy    [WAVES];
  real wave_phase [WAVES];
  real wave_weight[WAVES];

  // Band texture: flat spectrum from 1/50 to 1/8 cycles per pixel. Natural
  // texture: 1/f amplitudes from 1/64 to 1/6 cycles per pixel, log-uniform.
  // Both have random directions and a standard deviation of 25 levels.
  function automatic void new_texture(bit natural);
    real frequency;
    real angle;
    real power = 0.0;
    for (int w = 0; w < WAVES; w++) begin
      if (natural) frequency = $exp($ln(1.0 / 64.0) + $ln(64.0 / 6.0) * uniform(0.0, 1.0));
      else frequency = uniform(1.0 / 50.0, 1.0 / 8.0);
      angle          = uniform(0.0, 2.0 * PI);
      wave_fx[w]     = frequency * $cos(angle);
      wave_fy[w]     = frequency * $sin(angle);
      wave_phase[w]  = uniform(0.0, 2.0 * PI);
      wave_weight[w] = natural ? 1.0 / frequency : 1.0;
      power += wave_weight[w] * wave_weight[w] / 2.0;
    end
    for (int w = 0; w < WAVES; w++) wave_weight[w] *= 25.0 / $sqrt(power);
  endfunction

  function automatic real uniform(real low, real high);
    return low + (high - low) * real'($urandom()) / 4294967296.0;
  endfunction

  function automatic real gaussian();
    real u = uniform(1.0e-9, 1.0);
    real v = uniform(0.0, 1.0);
    return $sqrt(-2.0 * $ln(u)) * $cos(2.0 * PI * v);
  endfunction

  // Texture sampled at a continuous offset, so every sub-pixel shift is exact.
  task automatic send_frame(vtnr_model model, real offset_x, real offset_y);
    real value;
    int  sample;
    for (int y = 0; y < int'(SIZE); y++) begin
      @(posedge clk);
      for (int x = 0; x < int'(SIZE); x++) begin
        value = 128.0;
        for (int w = 0; w < WAVES; w++)
        value += wave_weight[w] * $cos(
            2.0 * PI * (wave_fx[w] * (x - offset_x) + wave_fy[w] * (y - offset_y)) + wave_phase[w]
        );
        sample = int'(value + noise_sigma * gaussian());
        sample = sample < 0 ? 0 : (sample > 255 ? 255 : sample);
        model.push_beat(16'(sample), x == 0 && y == 0, x == int'(SIZE) - 1);
      end
    end
  endtask

  // one component of the frame-to-frame shift, in pixels
  function automatic real draw_shift(int unsigned range, output int shift_class);
    real sign = $urandom_range(0, 1) ? 1.0 : -1.0;
    int  edges = (int'(range) - 2) / 4 + 1;
    shift_class = $urandom_range(0, 3);
    if (shift_class == 3) shift_class = CLASS_UNIFORM;
    case (shift_class)
      CLASS_EDGE:  return sign * (4.0 * $urandom_range(0, edges - 1) + 2.0 + uniform(-0.75, 0.75));
      CLASS_LIMIT: return sign * (real'(range) - uniform(0.25, 1.25));
      default:     return uniform(-real'(range) + 0.25, real'(range) - 0.25);
    endcase
  endfunction

  // ===========================================================================
  // Counts
  // ===========================================================================

  typedef struct {
    int unsigned hits;
    int unsigned total;
    int unsigned near_misses;
    int unsigned class_hits[CLASSES];
    int unsigned class_total[CLASSES];
    int unsigned outside;
    int unsigned untextured;
  } tally_t;

  tally_t tally       [2]                        [2];  // texture, block size
  string  texture_name[2] = '{"band", "natural"};

  // A block counts when its whole match at the true shift lies inside the
  // frame, because no vector can match a block whose content entered it.
  function automatic bit match_inside(int origin, int block, real shift);
    return $floor(real'(origin) - shift) >= 0.0 &&
        $ceil(real'(origin + block - 1) - shift) <= real'(SIZE - 1);
  endfunction

  // A frame is counted under the last class that either component was drawn from.
  task automatic run(bit natural, bit block16, int unsigned range, int unsigned measured);
    vtnr_model_cfg   cfg = new();
    vtnr_model       model = new();
    vtnr_model_frame f;
    int              block = block16 ? 16 : 8;
    int              blocks = int'(SIZE) / block;
    real             offset_x = 0.0;
    real             offset_y = 0.0;
    real             shift_x;
    real             shift_y;
    real             error_x;
    real             error_y;
    int              class_x;
    int              class_y;
    int              worst_class;
    int              vx;
    int              vy;
    bit              counted;
    int              hits = 0;
    int              total = 0;
    int              b;

    cfg.width        = SIZE;
    cfg.height       = SIZE;
    cfg.block16      = block16;
    cfg.search_range = range;
    cfg.hist_depth   = 2;
    cfg.penalty      = penalty;
    foreach (cfg.slot_base[s]) cfg.slot_base[s] = 64'h1_0000_0000 + 64'h10_0000 * s;
    model.estimators_present = 1'b1;
    model.coarse_columns     = columns;
    model.write_live(cfg);
    model.write_commit();
    model.write_enable(1'b1);

    // A new texture every third frame, whose own vectors are not counted,
    // keeps one texture from deciding a whole run.
    for (int n = 0; n < 3 * int'(measured) / 2; n++) begin
      if (n % 3 == 0) begin
        new_texture(natural);
        offset_x = 0.0;
        offset_y = 0.0;
        send_frame(model, offset_x, offset_y);
        if (!model.pop_frame(f)) $fatal(1, "no frame from the model");
        continue;
      end
      shift_x = draw_shift(range, class_x);
      shift_y = draw_shift(range, class_y);
      worst_class = class_x > class_y ? class_x : class_y;
      offset_x += shift_x;
      offset_y += shift_y;
      send_frame(model, offset_x, offset_y);
      if (!model.pop_frame(f)) $fatal(1, "no frame from the model");

      for (int by = 0; by < blocks; by++) begin
        for (int bx = 0; bx < blocks; bx++) begin
          b = by * blocks + bx;
          counted = match_inside(bx * block, block, shift_x) &&
              match_inside(by * block, block, shift_y);
          if (!counted) begin
            tally[natural][block16].outside++;
            continue;
          end
          if (f.block_dev[b] < 8 * block * block) begin
            tally[natural][block16].untextured++;
            continue;
          end

          vx      = $signed(f.field_vx[b][0]);
          vy      = $signed(f.field_vy[b][0]);
          error_x = real'(vx) / 4.0 + shift_x;
          error_y = real'(vy) / 4.0 + shift_y;
          total++;
          tally[natural][block16].class_total[worst_class]++;
          if (error_x * error_x <= 0.0625 + 1.0e-9 && error_y * error_y <= 0.0625 + 1.0e-9) begin
            hits++;
            tally[natural][block16].class_hits[worst_class]++;
            continue;
          end
          if (error_x * error_x <= 1.0 && error_y * error_y <= 1.0)
            tally[natural][block16].near_misses++;
          if ($test$plusargs("debug"))
            $display(
                "miss B %0d R %0d frame %0d (%0d, %0d): (%.2f, %.2f) v1 (%0d, %0d)",
                block,
                range,
                n,
                bx,
                by,
                shift_x,
                shift_y,
                vx,
                vy
            );
        end
      end
    end

    tally[natural][block16].hits += hits;
    tally[natural][block16].total += total;
    $display("%s texture, block %0d, range %0d: %0d of %0d within a quarter pixel (%.1f%%)",
             texture_name[natural], block, range, hits, total,
             100.0 * hits / (total > 0 ? total : 1));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    string  class_name [CLASSES] = '{"uniform", "near 4c+2", "near the range"};
    string  name;
    tally_t t;
    real    share;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("noise=%f", noise_sigma));
    void'($value$plusargs("penalty=%d", penalty));
    void'($value$plusargs("columns=%d", columns));
    process::self().srandom(seed);

    for (int natural = 0; natural < 2; natural++) begin
      run(natural, 1'b1, 16, 40);
      run(natural, 1'b1, 8, 12);
      run(natural, 1'b1, 4, 8);
      run(natural, 1'b0, 16, 10);
      run(natural, 1'b0, 8, 4);
      run(natural, 1'b0, 4, 4);
    end

    for (int natural = 0; natural < 2; natural++) begin
      for (int size = 1; size >= 0; size--) begin
        t = tally[natural][size];
        name = $sformatf("b%0d_%s", size ? 16 : 8, texture_name[natural]);
        for (int c = 0; c < CLASSES; c++)
        $display(
            "%s, shifts %s: %0d of %0d", name, class_name[c], t.class_hits[c], t.class_total[c]
        );
        $display("%s: %0d misses within one pixel, %0d farther", name, t.near_misses,
                 t.total - t.hits - t.near_misses);
        $display("%s: %0d blocks left out by the shift, %0d below the texture threshold", name,
                 t.outside, t.untextured);
        share = 100.0 * t.hits / (t.total > 0 ? t.total : 1);
        $display("RESULT motion_accuracy_%s %.1f%% (%0d of %0d textured blocks)", name, share,
                 t.hits, t.total);
        if (t.total < 1000) begin
          errors++;
          $display("ERROR %s: only %0d textured blocks measured", name, t.total);
        end
        if (share < TARGET) $display("NOTE %s: below the %.0f%% target", name, TARGET);
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
