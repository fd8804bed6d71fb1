// =============================================================================
// vtnr_spatial_pkg.sv : spatial filter types and clamp functions
// =============================================================================

package vtnr_spatial_pkg;

  import vtnr_pkg::*;

  // ===========================================================================
  // Line store
  // ===========================================================================

  localparam int unsigned SP_WORD_PIXELS = 4;  // columns of one lane in a store word
  localparam int unsigned SP_INDEX_W = $clog2(SP_WORD_PIXELS);
  localparam int unsigned SP_STORE_WORD_W = SP_WORD_PIXELS * PIXEL_W;  // 64
  localparam int unsigned SP_LANE_W = $clog2(SP_STORE_LINES);

  // ===========================================================================
  // Datapath widths
  // ===========================================================================

  localparam int unsigned SP_COLSUM_W = PIXEL_W + 4;  // 1, 4, 6, 4, 1 down a column
  localparam int unsigned SP_ISO_W = PIXEL_W + 8;  // binomial over the window, rounding included
  localparam int unsigned SP_DIRSUM_W = PIXEL_W + 3;  // 1, 2, 2, 2, 1 along a direction
  localparam int unsigned SP_EXCESS_W = $clog2(SP_EXCESS_MAX) + 1;  // 0 to 4,096
  localparam int unsigned SP_WEIGHT_W = $clog2(SP_WEIGHT_ONE) + 1;  // 0 to 256
  localparam int unsigned SP_DIFF_W = PIXEL_W + 1;  // signed difference of two samples
  localparam int unsigned SP_DIRECTIONS = 4;  // horizontal, rising, vertical, falling

  // ===========================================================================
  // Output queue
  // ===========================================================================

  // Outputs issued and not yet taken at the port never exceed the queue depth.
  // Sixteen covers the 14 cycles from issue to port, so a full-rate stream
  // never waits for a credit.
  localparam int unsigned SP_QUEUE_DEPTH = 16;

  // ===========================================================================
  // Types
  // ===========================================================================

  // Edge repeat of five taps. LOW0 and HIGH0 put the edge at the centre tap,
  // LOW1 and HIGH1 one tap from it. The AHEAD codes serve the last two pixels
  // of a line from a window that has not been shifted for them, so the centre
  // sits one or two taps to the right.
  typedef enum logic [2:0] {
    CLAMP_NONE         = 3'd0,
    CLAMP_LOW0         = 3'd1,
    CLAMP_LOW1         = 3'd2,
    CLAMP_HIGH1        = 3'd3,
    CLAMP_HIGH0        = 3'd4,
    CLAMP_AHEAD1_HIGH1 = 3'd5,
    CLAMP_AHEAD1_HIGH0 = 3'd6,
    CLAMP_AHEAD2_HIGH0 = 3'd7
  } clamp_e;

  typedef logic [PIXEL_W-1:0] sample_t;

  // five samples of one column, entry 0 on the top row
  typedef sample_t [SP_TAPS-1:0] taps_t;

  typedef struct packed {
    taps_t                  taps;
    logic [SP_COLSUM_W-1:0] sum;
  } column_t;

  typedef column_t [SP_TAPS-1:0] window_t;  // entry 0 on the left

  // an output pixel travelling beside the datapath
  typedef struct packed {
    logic             valid;
    logic [CTX_W-1:0] ctx;
    clamp_e           hclamp;
    logic             sof;
    logic             eol;
    logic             eof;
  } sp_out_t;

  // a filtered pixel in the output queue
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic             sof;
    logic             eol;
    logic             eof;
    sample_t          data;
  } sp_queue_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // tap that stands in for tap i under an edge repeat
  function automatic int unsigned clamp_source(input clamp_e code, input int unsigned i);
    int unsigned source;
    source = i;
    case (code)
      CLAMP_LOW0:         source = (i < 2) ? 2 : i;
      CLAMP_LOW1:         source = (i < 1) ? 1 : i;
      CLAMP_HIGH1:        source = (i > 3) ? 3 : i;
      CLAMP_HIGH0:        source = (i > 2) ? 2 : i;
      CLAMP_AHEAD1_HIGH1: source = (i > 2) ? 4 : i + 1;
      CLAMP_AHEAD1_HIGH0: source = (i > 1) ? 3 : i + 1;
      CLAMP_AHEAD2_HIGH0: source = (i > 1) ? 4 : i + 2;
      default:            source = i;
    endcase
    return source;
  endfunction

  function automatic taps_t clamp_taps(input taps_t taps, input clamp_e code);
    taps_t clamped;
    for (int unsigned i = 0; i < SP_TAPS; i++) begin
      clamped[i] = taps[clamp_source(code, i)];
    end
    return clamped;
  endfunction

  function automatic window_t clamp_window(input window_t window, input clamp_e code);
    window_t clamped;
    for (int unsigned i = 0; i < SP_TAPS; i++) begin
      clamped[i] = window[clamp_source(code, i)];
    end
    return clamped;
  endfunction

  // edge repeat of the row or column at position pos of size positions
  function automatic clamp_e edge_clamp(input logic [DIM_W-1:0] pos, input logic [DIM_W-1:0] size);
    clamp_e code;
    if (pos == '0) begin
      code = CLAMP_LOW0;
    end else if (pos == DIM_W'(1)) begin
      code = CLAMP_LOW1;
    end else if (pos == size - DIM_W'(1)) begin
      code = CLAMP_HIGH0;
    end else if (pos == size - DIM_W'(2)) begin
      code = CLAMP_HIGH1;
    end else begin
      code = CLAMP_NONE;
    end
    return code;
  endfunction

endpackage
