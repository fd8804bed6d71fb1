// =============================================================================
// vtnr_cache_pkg.sv : tile cache types
// =============================================================================

package vtnr_cache_pkg;

  import vtnr_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned TILE_ROW_W = $clog2(MAX_HEIGHT / TILE_LINES);
  localparam int unsigned WIN_STRIP_W = $clog2(WIN_STRIPS);
  localparam int unsigned WIN_ROW_W = $clog2(WIN_ROWS);
  localparam int unsigned LINE_W = $clog2(TILE_LINES);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [1:0] {
    TILE_EMPTY   = 2'd0,
    TILE_PENDING = 2'd1,
    TILE_VALID   = 2'd2
  } tile_state_e;

  // one tile of a reference frame
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;   // frame slot
    logic [STRIP_W-1:0]    strip;
    logic [TILE_ROW_W-1:0] row;
  } tile_tag_t;

  // tiles of one posted window
  typedef struct packed {
    logic [STRIP_W-1:0]     first_strip;
    logic [TILE_ROW_W-1:0]  first_row;
    logic [WIN_STRIP_W-1:0] last_strip;   // strips after the first
    logic [WIN_ROW_W-1:0]   last_row;     // tile rows after the first
  } window_t;

endpackage
