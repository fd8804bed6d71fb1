// =============================================================================
// vtnr_motion_scene.svh : textured frames with known motion
// =============================================================================

typedef enum int {
  MOTION_GLOBAL,
  MOTION_OPPOSITE,
  MOTION_ROTATION
} motion_e;

class vtnr_motion_scene extends vtnr_scene;

  localparam real TWO_PI = 6.283185307179586;

  motion_e     motion           = MOTION_GLOBAL;
  int          step_x       [$];  // quarter pixels per frame, cycled
  int          step_y       [$];
  real         angle_step       = 0.0;  // radians per frame
  int unsigned speckle_percent  = 0;  // share of the level that is speckle
  bit          texture_on       = 1'b1;

  // plane waves of the texture
  real         wave_fx      [$];
  real         wave_fy      [$];
  real         wave_phase   [$];
  real         wave_weight  [$];
  real         weight_sum       = 0.0;

  // content position of the next frame, in pixels, and its rotation
  real         position_x       = 0.0;
  real         position_y       = 0.0;
  real         angle            = 0.0;

  // true vector from each frame to the one before, quarter pixels
  int          truth_x      [$];
  int          truth_y      [$];

  function new(int unsigned width, int unsigned height, int unsigned depth_bits,
               int unsigned waves = 6, real low = 0.02, real high = 0.07);
    super.new(width, height, depth_bits, SCENE_SPECKLE);
    upper_noise = 1'b0;

    // directions spread over a half turn, so that no motion is ambiguous
    for (int i = 0; i < int'(waves); i++) begin
      int turn = $urandom_range(0, 500);
      int size = $urandom_range(0, 1000);
      int phase = $urandom_range(0, 1000);
      int weight = $urandom_range(0, 500);
      add_wave(i, waves, low, high, '{turn, size, phase, weight});
    end
    texture_on = waves > 0;
  endfunction

  // One wave from its four draws: direction jitter and weight in 0 to 500,
  // radius and phase in 0 to 1000
  function void add_wave(int index, int unsigned waves, real low, real high, int draw[4]);
    real direction = TWO_PI / 2.0 * (real'(index) + real'(draw[0]) / 1000.0) / waves;
    real radius = low + (high - low) * real'(draw[1]) / 1000.0;
    wave_fx.push_back(radius * $cos(direction));
    wave_fy.push_back(radius * $sin(direction));
    wave_phase.push_back(TWO_PI * real'(draw[2]) / 1000.0);
    wave_weight.push_back(0.5 + real'(draw[3]) / 1000.0);
    weight_sum += wave_weight[index];
  endfunction

  // Replaces the waves by ones built from a list of draws, four per wave
  function void set_waves(int draws[$], real low, real high);
    int unsigned waves = draws.size() / 4;
    wave_fx.delete();
    wave_fy.delete();
    wave_phase.delete();
    wave_weight.delete();
    weight_sum = 0.0;
    for (int i = 0; i < int'(waves); i++)
    add_wave(i, waves, low, high, '{draws[4*i], draws[4*i+1], draws[4*i+2], draws[4*i+3]});
    texture_on = waves > 0;
  endfunction

  // Draws of the accuracy phantom at seeds 71 and 72, as the two-state simulator's
  // $urandom gives them after srandom. They are kept as numbers because another
  // simulator's generator gives other draws, and so another texture.
  static function void accuracy_draws(int unsigned seed, output int draws[$]);
    case (seed)
      71: draws = '{42, 541, 98, 296, 360, 265, 713, 427, 266, 155, 868, 421,
                    89, 249, 0, 103, 468, 121, 591, 20, 424, 335, 221, 482};
      72: draws = '{11, 561, 347, 109, 114, 269, 282, 412, 442, 47, 855, 283,
                    0, 211, 427, 296, 295, 327, 313, 242, 252, 122, 1, 79};
      default: draws.delete();
    endcase
  endfunction

  function void set_steps(int x[$], int y[$]);
    step_x = x;
    step_y = y;
  endfunction

  // ===========================================================================
  // Texture
  // ===========================================================================

  // Adds the waves, displaced by (dx, dy) and turned by `turn` about the
  // frame centre, to columns x0 to x1. Each wave is split into a product of
  // a column term and a line term, so a frame costs O(W + H) cosines.
  function void add_texture(ref real level[], input int x0, input int x1, input real dx,
                            input real dy, input real turn);
    real centre_x = real'(width) / 2.0;
    real centre_y = real'(height) / 2.0;
    real column_cos[];
    real column_sin[];
    real line_cos[];
    real line_sin[];

    column_cos = new[width];
    column_sin = new[width];
    line_cos   = new[height];
    line_sin   = new[height];
    foreach (wave_fx[i]) begin
      // the content at p is the texture at R(-turn)(p - c) + c - d
      real fx = wave_fx[i] * $cos(turn) + wave_fy[i] * $sin(turn);
      real fy = -wave_fx[i] * $sin(turn) + wave_fy[i] * $cos(turn);
      real phase = wave_phase[i] + TWO_PI * (wave_fx[i] * (centre_x - dx) +
                                             wave_fy[i] * (centre_y - dy));
      for (int x = x0; x <= x1; x++) begin
        column_cos[x] = $cos(TWO_PI * fx * (real'(x) - centre_x) + phase);
        column_sin[x] = $sin(TWO_PI * fx * (real'(x) - centre_x) + phase);
      end
      for (int y = 0; y < int'(height); y++) begin
        line_cos[y] = $cos(TWO_PI * fy * (real'(y) - centre_y));
        line_sin[y] = $sin(TWO_PI * fy * (real'(y) - centre_y));
      end
      for (int y = 0; y < int'(height); y++)
      for (int x = x0; x <= x1; x++)
      level[y*width+x] += wave_weight[i] *
          (column_cos[x] * line_cos[y] - column_sin[x] * line_sin[y]);
    end
  endfunction

  // ===========================================================================
  // Frames
  // ===========================================================================

  virtual function pix_array_t next_frame();
    pix_array_t pix = new[width * height];
    real        level[];
    real        full = real'(mask());

    // motion from the previous frame
    if (frame_index > 0) begin
      int dx = step_x.size() > 0 ? step_x[(frame_index-1)%step_x.size()] : 0;
      int dy = step_y.size() > 0 ? step_y[(frame_index-1)%step_y.size()] : 0;
      position_x += real'(dx) / 4.0;
      position_y += real'(dy) / 4.0;
      angle += angle_step;
      truth_x.push_back(-dx);
      truth_y.push_back(-dy);
    end else begin
      truth_x.push_back(0);
      truth_y.push_back(0);
    end

    level = new[width * height];
    foreach (level[i]) level[i] = 0.0;
    if (texture_on) begin
      case (motion)
        MOTION_OPPOSITE: begin
          add_texture(level, 0, width / 2 - 1, position_x, position_y, 0.0);
          add_texture(level, width / 2, width - 1, -position_x, -position_y, 0.0);
        end
        MOTION_ROTATION: add_texture(level, 0, width - 1, 0.0, 0.0, angle);
        default:         add_texture(level, 0, width - 1, position_x, position_y, 0.0);
      endcase
    end

    foreach (pix[i]) begin
      real value = texture_on ? 0.1 + 0.8 * (level[i] + weight_sum) / (2.0 * weight_sum) : 0.5;
      if (speckle_percent != 0) begin
        // Rayleigh amplitude of unit mean power, new in every frame
        real uniform = (real'($urandom_range(0, 65535)) + 1.0) / 65536.0;
        real amplitude = $sqrt(-$ln(uniform));
        value *= 1.0 - speckle_percent / 100.0 + amplitude * speckle_percent / 100.0;
      end
      value = value * full + 0.5;
      if (value > full) value = full;
      if (value < 0.0) value = 0.0;
      pix[i] = shortint'(int'($floor(value)));
    end
    frame_index++;
    return pix;
  endfunction

endclass
