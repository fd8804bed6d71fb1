// =============================================================================
// vtnr_model_cfg.svh : one register set of the reference model
// =============================================================================

class vtnr_model_cfg;

  int unsigned     width            = 64;
  int unsigned     height           = 64;
  int unsigned     depth_code       = 0;
  bit              block16          = 1'b1;
  int unsigned     search_range     = 16;
  int unsigned     hist_depth       = 5;
  int unsigned     excl_mult        = 48;
  int unsigned     cut_fraction     = 128;
  int unsigned     penalty          = 8;
  int unsigned     weight           = 256;
  bit              sp_enable        = 1'b0;
  int unsigned     sp_strength      = 256;
  int unsigned     sp_threshold     = 32;
  int unsigned     sp_gain          = 64;
  int unsigned     angles           = 1;
  longint unsigned slot_base   [6];

  function vtnr_model_cfg copy();
    vtnr_model_cfg other = new();
    other.width        = width;
    other.height       = height;
    other.depth_code   = depth_code;
    other.block16      = block16;
    other.search_range = search_range;
    other.hist_depth   = hist_depth;
    other.excl_mult    = excl_mult;
    other.cut_fraction = cut_fraction;
    other.penalty      = penalty;
    other.weight       = weight;
    other.sp_enable    = sp_enable;
    other.sp_strength  = sp_strength;
    other.sp_threshold = sp_threshold;
    other.sp_gain      = sp_gain;
    other.angles       = angles;
    other.slot_base    = slot_base;
    return other;
  endfunction

endclass
