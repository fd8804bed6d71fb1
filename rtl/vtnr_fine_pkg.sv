// =============================================================================
// vtnr_fine_pkg.sv : fine estimator types and constants
// =============================================================================

package vtnr_fine_pkg;

  import vtnr_pkg::*;

  // ===========================================================================
  // Windows
  // ===========================================================================

  localparam int unsigned WIN_SIDE = FINE_WINDOW;  // 22 at 16x16, 14 used at 8x8
  localparam int unsigned WIN_ROW_W = $clog2(WIN_SIDE);
  localparam int unsigned TILE = 8;  // side of one array slice
  localparam int unsigned TILE_SPAN = TILE + 1;  // reference samples per slice side
  localparam int unsigned SUB_SIDE = TILE + 6;  // window side of one slice, 14
  localparam int unsigned SHIFT_W = 3;  // integer offset into the window
  localparam int unsigned MAX_SHIFT = 5;
  localparam int unsigned SECOND_X = MAX_BLOCK + 6 - SEG_PIXELS;  // 5, second read of a 16x16 line

  typedef logic [PIXEL_W-1:0] pixel_t;
  typedef pixel_t [WIN_SIDE-1:0] win_line_t;
  typedef win_line_t [WIN_SIDE-1:0] window_t;
  typedef pixel_t [MAX_BLOCK-1:0] cur_line_t;
  typedef cur_line_t [MAX_BLOCK-1:0] cur_block_t;

  // ===========================================================================
  // Search
  // ===========================================================================

  localparam int unsigned CENTRE_W = 6;  // signed full pixels, -16 to 16
  localparam int unsigned LENGTH_W = 8;  // |vx| + |vy|, up to 128
  localparam int unsigned GRID = 5;  // candidate grid side of a round
  localparam int unsigned GRID_N = GRID * GRID;

  typedef logic signed [CENTRE_W-1:0] centre_t;
  typedef logic signed [VEC_W+1:0] wide_vec_t;

  // search settings of one block, fixed while it is searched
  typedef struct packed {
    logic               block16;
    logic [RANGE_W-1:0] range;
    centre_t            cx;
    centre_t            cy;
  } search_cfg_t;

  // carried through the array with each candidate
  typedef struct packed {
    vec_t                vec;
    logic [LENGTH_W-1:0] length;
    logic                block_first;
    logic                round_last;
    logic                block_last;
  } cand_tag_t;

  localparam int unsigned TAG_W = $bits(cand_tag_t);

  // ===========================================================================
  // Candidate masks
  // ===========================================================================

  // grid position k holds offset (k mod 5 - 2, k / 5 - 2) times the step
  function automatic logic [GRID_N-1:0] grid_mask(input logic [GRID-1:0] x_ok,
                                                  input logic [GRID-1:0] y_ok);
    logic [GRID_N-1:0] mask;
    for (int row = 0; row < GRID; row++) begin
      for (int column = 0; column < GRID; column++) begin
        mask[row*GRID+column] = x_ok[column] && y_ok[row];
      end
    end
    return mask;
  endfunction

  // round 1, full pixels around the centre within [-R, R]
  function automatic logic [GRID-1:0] full_ok(input centre_t centre,
                                              input logic [RANGE_W-1:0] range);
    logic        [GRID-1:0] ok;
    logic signed [     7:0] position;
    for (int i = 0; i < GRID; i++) begin
      position = 8'(centre) + 8'(i - 2);
      ok[i]    = (position <= $signed({3'b000, range})) && (position >= -$signed({3'b000, range}));
    end
    return ok;
  endfunction

  // rounds 2 and 3, the neighbours at one step within [-4R, 4R]
  function automatic logic [GRID-1:0] near_ok(input vec_comp_t base, input logic [2:0] step,
                                              input logic [RANGE_W-1:0] range);
    logic      [GRID-1:0] ok;
    wide_vec_t            position;
    wide_vec_t            limit;
    limit = wide_vec_t'({range, 2'b00});
    ok    = '0;
    for (int i = 1; i < GRID - 1; i++) begin
      position = wide_vec_t'(base) + wide_vec_t'(i - 2) * wide_vec_t'(step);
      ok[i]    = (position <= limit) && (position >= -limit);
    end
    return ok;
  endfunction

endpackage
