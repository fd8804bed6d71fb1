// =============================================================================
// vtnr_pattern_scene.svh : flat fields, step edges and thin lines
// =============================================================================

typedef enum int {
  PATTERN_UNIFORM,
  PATTERN_STEP,
  PATTERN_LINE
} pattern_e;

class vtnr_pattern_scene extends vtnr_scene;

  pattern_e pattern;
  int unsigned angle;  // 0, 45, 90 or 135 degrees, along the edge or line
  int unsigned low;
  int unsigned high;

  function new(int unsigned width, int unsigned height, int unsigned depth_bits, pattern_e pattern,
               int unsigned angle, int unsigned low, int unsigned high);
    super.new(width, height, depth_bits, SCENE_STATIC);
    this.pattern = pattern;
    this.angle   = angle;
    this.low     = low & mask();
    this.high    = high & mask();
    for (int y = 0; y < int'(height); y++)
      for (int x = 0; x < int'(width); x++) base[y*width+x] = shortint'(level(x, y));
  endfunction

  // Signed distance of a pixel from the centre line, in steps across it
  function int across(int x, int y);
    int cx = width / 2;
    int cy = height / 2;
    case (angle)
      0:       return y - cy;
      45:      return (x - cx) + (y - cy);
      90:      return x - cx;
      default: return (x - cx) - (y - cy);
    endcase
  endfunction

  function int unsigned level(int x, int y);
    case (pattern)
      PATTERN_STEP: return (across(x, y) >= 0) ? high : low;
      PATTERN_LINE: return (across(x, y) == 0) ? high : low;
      default:      return low;
    endcase
  endfunction

  // The smallest contrast of section 8.8 in any window that holds the edge
  // or line, which is one step between the two levels.
  function int unsigned contrast();
    return (high > low) ? high - low : low - high;
  endfunction

  // the same frame every time, with new bits above the depth
  virtual function pix_array_t next_frame();
    pix_array_t pix = new[width * height];
    foreach (pix[i]) begin
      int unsigned value = base[i];
      if (upper_noise && depth_bits < 16) value |= $urandom_range(0, 65535) & ~mask();
      pix[i] = shortint'(value);
    end
    frame_index++;
    return pix;
  endfunction

  function string describe();
    return $sformatf("%s at %0d degrees, %0d and %0d", pattern.name(), angle, low, high);
  endfunction

endclass
