// =============================================================================
// vtnr_scene.svh : test frame content and stream shapes
// =============================================================================

typedef shortint unsigned pix_array_t[];
typedef beat_t beat_queue_t[$];

class vtnr_scene;

  int unsigned      width;
  int unsigned      height;
  int unsigned      depth_bits;
  scene_e           kind;
  bit               upper_noise    = 1'b1;  // random bits above the depth
  int unsigned      frame_index    = 0;
  shortint unsigned base       [];

  function new(int unsigned width, int unsigned height, int unsigned depth_bits, scene_e kind);
    int unsigned phase_x = $urandom_range(0, 255);
    int unsigned phase_y = $urandom_range(0, 255);

    this.width      = width;
    this.height     = height;
    this.depth_bits = depth_bits;
    this.kind       = kind;
    base            = new[width * height];

    // smooth background with a few bright blobs
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int unsigned value = ((x + phase_x) * 3 + (y + phase_y) * 2) % 512;
        if (((x / 24) + (y / 20)) % 5 == 0) value += 300;
        base[y*width+x] = shortint'(scale(value, 1024));
      end
    end
  endfunction

  function int unsigned mask();
    return (depth_bits >= 16) ? 32'hFFFF : ((32'h1 << depth_bits) - 1);
  endfunction

  // value out of range, scaled to the depth
  function int unsigned scale(int unsigned value, int unsigned range);
    return int'((longint'(value) * (longint'(mask()) + 1)) / range) & mask();
  endfunction

  virtual function pix_array_t next_frame();
    pix_array_t  pix = new[width * height];
    int unsigned noise_span = (mask() >> 3) + 1;
    int          shift = int'(frame_index % 3) - 1;

    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int unsigned value;
        int          src_x = x + shift;
        if (src_x < 0) src_x = 0;
        if (src_x >= int'(width)) src_x = width - 1;
        case (kind)
          SCENE_RANDOM: value = $urandom_range(0, 65535);
          SCENE_STATIC: value = base[y*width+x];
          SCENE_SMOOTH: begin
            value = base[y*width+src_x] + $urandom_range(0, noise_span - 1);
            if (value > mask()) value = mask();
          end
          default: begin
            longint product = longint'(base[y*width+src_x]) * $urandom_range(32, 224);
            value = int'(product >> 7);
            if (value > mask()) value = mask();
          end
        endcase
        if (upper_noise && depth_bits < 16)
          value = (value & mask()) | ($urandom_range(0, 65535) & ~mask());
        pix[y*width+x] = shortint'(value);
      end
    end
    frame_index++;
    return pix;
  endfunction

  // masked pixel as the block stores it
  function shortint unsigned masked(shortint unsigned value);
    return shortint'(value & mask());
  endfunction

  // ===========================================================================
  // Stream shapes
  // ===========================================================================

  static function void add_line(ref beat_queue_t beats, input pix_array_t pix, input int width,
                                input int y, input int count, input bit tlast, input bit first);
    for (int x = 0; x < count; x++) begin
      beat_t beat;
      beat.data = (x < width) ? pix[y*width+x] : 16'($urandom_range(0, 65535));
      beat.user = first && (x == 0);
      beat.last = tlast && (x == count - 1);
      beats.push_back(beat);
    end
  endfunction

  // Builds the beats of one frame. `where` returns the line or beat that the
  // shape changed, for messages.
  static function beat_queue_t build(pix_array_t pix, int width, int height, shape_e shape,
                                     output int where);
    beat_queue_t beats;
    int          lines = height;
    int          odd_line = $urandom_range(0, height - 1);

    where = -1;
    case (shape)
      SHAPE_EARLY_TUSER, SHAPE_EARLY_TUSER_MIDLINE: lines = $urandom_range(1, height - 1);
      SHAPE_EXTRA_LINES: lines = height + $urandom_range(1, 3);
      default: ;
    endcase

    for (int y = 0; y < lines; y++) begin
      int count = width;
      bit tlast = 1'b1;
      int row = (y < height) ? y : height - 1;
      if (y == odd_line && shape == SHAPE_SHORT_LINE) count = $urandom_range(1, width - 1);
      if (y == odd_line && shape == SHAPE_LONG_LINE) count = width + $urandom_range(1, 40);
      if (y == odd_line && shape == SHAPE_NO_TLAST) tlast = 1'b0;
      add_line(beats, pix, width, row, count, tlast, y == 0);
    end

    case (shape)
      SHAPE_SHORT_LINE, SHAPE_LONG_LINE, SHAPE_NO_TLAST: where = odd_line;
      SHAPE_EARLY_TUSER, SHAPE_EXTRA_LINES: where = lines;
      SHAPE_EARLY_TUSER_MIDLINE: begin
        int count = $urandom_range(1, width - 1);
        add_line(beats, pix, width, lines, count, 1'b0, 1'b0);
        where = lines;
      end
      SHAPE_MID_START: begin
        where = $urandom_range(1, width * height / 2);
        for (int i = 0; i < where; i++) void'(beats.pop_front());
      end
      default: ;
    endcase
    return beats;
  endfunction

endclass
