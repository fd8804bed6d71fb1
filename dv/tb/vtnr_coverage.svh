// =============================================================================
// vtnr_coverage.svh : test-plan cover points
// =============================================================================

typedef enum int {
  FLUSH_COMMAND,
  FLUSH_SIZE,
  FLUSH_FORMAT,
  FLUSH_MALFORMED,
  FLUSH_BASE,
  FLUSH_SCENE_CUT
} flush_cause_e;

typedef enum int {
  HOLD_ENABLE,
  HOLD_NO_SET,
  HOLD_SLOT
} hold_cause_e;

typedef enum int {
  SPATIAL_SAME,
  SPATIAL_SET,
  SPATIAL_CLEARED,
  SPATIAL_WIDTH_ON,
  SPATIAL_WIDTH_OFF
} spatial_change_e;

typedef enum int {
  ANGLE_IN_STEP,
  ANGLE_BREAK,
  ANGLE_INDEX_HIGH,
  ANGLE_K_CHANGE
} angle_event_e;

class vtnr_coverage;

  // ===========================================================================
  // Sampled values
  // ===========================================================================

  int unsigned  depth_code;
  bit           block16;
  int unsigned  search_range;
  int unsigned  hist_depth;
  bit           size_64x64;
  bit           size_not_multiple;
  bit           size_8mod16_b8;
  bit           size_large;

  shape_e       shape;

  int unsigned  read_id;
  logic   [1:0] read_resp;
  int unsigned  write_id;
  logic   [1:0] write_resp;

  flush_cause_e flush_cause;
  hold_cause_e  hold_cause;

  bit              sp_enable;
  int unsigned     sp_strength;
  int unsigned     sp_threshold;
  int unsigned     sp_gain;
  int unsigned     sp_depth_code;
  spatial_change_e sp_change;
  bit              held_enabled;

  int unsigned     angles;
  angle_event_e    angle_event;
  int unsigned     mean_count;
  bit              offset_below;
  bit              offset_above;

  // ===========================================================================
  // Covergroups
  // ===========================================================================

  covergroup cg_config;
    cp_depth: coverpoint depth_code {
      bins depth8 = {0}; bins depth10 = {1}; bins depth12 = {2}; bins depth16 = {3};
    }
    cp_block: coverpoint block16 {bins block8 = {0}; bins block16 = {1};}
    cp_range: coverpoint search_range {
      bins range4 = {4}; bins range5 = {5}; bins range6 = {6}; bins range7 = {7};
      bins range8 = {8}; bins range9 = {9}; bins range10 = {10}; bins range11 = {11};
      bins range12 = {12}; bins range13 = {13}; bins range14 = {14}; bins range15 = {15};
      bins range16 = {16};
    }
    cp_history: coverpoint hist_depth {
      bins history1 = {1}; bins history2 = {2}; bins history3 = {3}; bins history4 = {4};
      bins history5 = {5};
    }
    cp_size_64x64: coverpoint size_64x64 {bins hit = {1};}
    cp_size_not_multiple: coverpoint size_not_multiple {bins hit = {1};}
    cp_size_8mod16_b8: coverpoint size_8mod16_b8 {bins hit = {1};}
    cp_size_large: coverpoint size_large {bins hit = {1};}
  endgroup

  covergroup cg_shape;
    cp_shape: coverpoint shape {
      bins short_line = {SHAPE_SHORT_LINE};
      bins long_line = {SHAPE_LONG_LINE};
      bins no_tlast = {SHAPE_NO_TLAST};
      bins early_tuser = {SHAPE_EARLY_TUSER};
      bins early_tuser_midline = {SHAPE_EARLY_TUSER_MIDLINE};
      bins extra_lines = {SHAPE_EXTRA_LINES};
      bins mid_start = {SHAPE_MID_START};
    }
  endgroup

  covergroup cg_read_error;
    cp_source: coverpoint read_id {
      bins ref1 = {0};
      bins ref2 = {1};
      bins ref3 = {2};
      bins ref4 = {3};
      bins decimated_band = {4};
      bins field_band = {5};
    }
    cp_resp: coverpoint read_resp {bins slverr = {2'b10}; bins decerr = {2'b11};}
    cx_source_resp: cross cp_source, cp_resp;
  endgroup

  covergroup cg_write_error;
    cp_region: coverpoint write_id {bins frame = {0}; bins decimated = {1}; bins field = {2};}
    cp_resp: coverpoint write_resp {bins slverr = {2'b10}; bins decerr = {2'b11};}
  endgroup

  covergroup cg_flush;
    cp_cause: coverpoint flush_cause {
      bins command = {FLUSH_COMMAND};
      bins size = {FLUSH_SIZE};
      bins format = {FLUSH_FORMAT};
      bins malformed = {FLUSH_MALFORMED};
      bins base = {FLUSH_BASE};
      bins scene_cut = {FLUSH_SCENE_CUT};
    }
  endgroup

  covergroup cg_hold;
    cp_cause: coverpoint hold_cause {
      bins enable_low = {HOLD_ENABLE}; bins no_committed_set = {HOLD_NO_SET};
      bins slot_not_free = {HOLD_SLOT};
    }
  endgroup

  covergroup cg_spatial;
    cp_enable: coverpoint sp_enable {bins off = {0}; bins on = {1};}
    cp_strength: coverpoint sp_strength iff (sp_enable) {
      bins zero = {0}; bins partial = {[1 : 255]}; bins full = {256};
    }
    cp_threshold: coverpoint sp_threshold iff (sp_enable) {
      bins zero = {0}; bins middle = {[1 : 65534]}; bins top = {65535};
    }
    cp_gain: coverpoint sp_gain iff (sp_enable) {
      bins zero = {0}; bins middle = {[1 : 254]}; bins top = {255};
    }
    cp_depth: coverpoint sp_depth_code iff (sp_enable) {
      bins depth8 = {0}; bins depth10 = {1}; bins depth12 = {2}; bins depth16 = {3};
    }
  endgroup

  covergroup cg_spatial_change;
    cp_change: coverpoint sp_change {
      bins same_enabled = {SPATIAL_SAME};
      bins enable_set = {SPATIAL_SET};
      bins enable_cleared = {SPATIAL_CLEARED};
      bins width_enabled = {SPATIAL_WIDTH_ON};
      bins width_disabled = {SPATIAL_WIDTH_OFF};
    }
  endgroup

  covergroup cg_output_hold;
    cp_held_line: coverpoint held_enabled {bins filter_off = {0}; bins filter_on = {1};}
  endgroup

  covergroup cg_compound;
    cp_angles: coverpoint angles {
      bins k1 = {1}; bins k2 = {2}; bins k3 = {3}; bins k4 = {4}; bins k5 = {5};
    }
    cp_event: coverpoint angle_event iff (angles >= 2) {
      bins in_step = {ANGLE_IN_STEP}; bins sequence_break = {ANGLE_BREAK};
      bins index_high = {ANGLE_INDEX_HIGH}; bins k_change = {ANGLE_K_CHANGE};
    }
    cx_angles_event: cross cp_angles, cp_event {
      ignore_bins single = binsof (cp_angles.k1);
    }
  endgroup

  covergroup cg_mean;
    cp_count: coverpoint mean_count {
      bins n1 = {1}; bins n2 = {2}; bins n3 = {3}; bins n4 = {4}; bins n5 = {5};
    }
  endgroup

  covergroup cg_offset;
    cp_below: coverpoint offset_below {bins seen = {1};}
    cp_above: coverpoint offset_above {bins seen = {1};}
  endgroup

  function new();
    cg_compound       = new();
    cg_mean           = new();
    cg_offset         = new();
    cg_spatial        = new();
    cg_spatial_change = new();
    cg_output_hold    = new();
    cg_config      = new();
    cg_shape       = new();
    cg_read_error  = new();
    cg_write_error = new();
    cg_flush       = new();
    cg_hold        = new();
  endfunction

  // ===========================================================================
  // Sampling
  // ===========================================================================

  // one frame's sequence decision, the counts of its mean and its offsets
  function void sample_compound(int unsigned k, angle_event_e event_kind,
                                int unsigned counts[6], int unsigned below,
                                int unsigned above);
    angles      = k;
    angle_event = event_kind;
    cg_compound.sample();
    for (int n = 1; n <= 5; n++) begin
      if (counts[n] == 0) continue;
      mean_count = n;
      cg_mean.sample();
    end
    offset_below = below > 0;
    offset_above = above > 0;
    cg_offset.sample();
  endfunction

  function void sample_config(vtnr_model_cfg cfg);
    int unsigned block = cfg.block16 ? 16 : 8;

    depth_code        = cfg.depth_code;
    block16           = cfg.block16;
    search_range      = cfg.search_range;
    hist_depth        = cfg.hist_depth;
    size_64x64        = cfg.width == 64 && cfg.height == 64;
    size_not_multiple = cfg.width % block != 0 || cfg.height % block != 0;
    size_8mod16_b8    = !cfg.block16 && cfg.width % 16 == 8;
    size_large        = cfg.width >= 1024 || cfg.height >= 1024 || cfg.width * cfg.height >= 512 * 512;
    cg_config.sample();
  endfunction

  function void sample_spatial(vtnr_model_cfg cfg);
    sp_enable     = cfg.sp_enable;
    sp_strength   = cfg.sp_strength;
    sp_threshold  = cfg.sp_threshold;
    sp_gain       = cfg.sp_gain;
    sp_depth_code = cfg.depth_code;
    cg_spatial.sample();
  endfunction

  // boundary between two frames that follow each other
  function void sample_spatial_change(vtnr_model_cfg older, vtnr_model_cfg newer);
    if (older.width != newer.width)
      sp_change = newer.sp_enable ? SPATIAL_WIDTH_ON : SPATIAL_WIDTH_OFF;
    else if (older.sp_enable != newer.sp_enable)
      sp_change = newer.sp_enable ? SPATIAL_SET : SPATIAL_CLEARED;
    else if (newer.sp_enable) sp_change = SPATIAL_SAME;
    else return;
    cg_spatial_change.sample();
  endfunction

  // output TVALID held without TREADY for longer than a line
  function void sample_output_hold(bit enabled);
    held_enabled = enabled;
    cg_output_hold.sample();
  endfunction

  function void sample_shape(shape_e value);
    shape = value;
    cg_shape.sample();
  endfunction

  function void sample_read_error(int unsigned id, logic [1:0] resp);
    read_id   = id;
    read_resp = resp;
    cg_read_error.sample();
  endfunction

  function void sample_write_error(int unsigned id, logic [1:0] resp);
    write_id   = id;
    write_resp = resp;
    cg_write_error.sample();
  endfunction

  function void sample_flush(flush_cause_e cause);
    flush_cause = cause;
    cg_flush.sample();
  endfunction

  function void sample_hold(hold_cause_e cause);
    hold_cause = cause;
    cg_hold.sample();
  endfunction

endclass
