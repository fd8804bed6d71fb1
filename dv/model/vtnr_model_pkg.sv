// =============================================================================
// vtnr_model_pkg.sv : reference model of the Villach-TNR block
// =============================================================================

package vtnr_model_pkg;

  `include "vtnr_model_cfg.svh"
  `include "vtnr_model_frame.svh"
  `include "vtnr_model.svh"

endpackage
