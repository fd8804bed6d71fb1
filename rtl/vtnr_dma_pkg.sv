// =============================================================================
// vtnr_dma_pkg.sv : DMA burst records and widths
// =============================================================================

package vtnr_dma_pkg;

  import vtnr_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);  // 5
  localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_SHIFT;  // address in beats
  localparam int unsigned PAGE_OFFSET_W = PAGE_BITS - BEAT_SHIFT;  // beat within a page
  localparam int unsigned PAGE_BEATS = 1 << PAGE_OFFSET_W;  // 128
  localparam int unsigned BURST_W = $clog2(MAX_BURST_BEATS + 1);  // 1 to 16 beats
  localparam int unsigned BURST_LEN_W = $clog2(MAX_BURST_BEATS);  // beats minus one
  localparam int unsigned RD_ID_W = $clog2(NUM_RD);
  localparam int unsigned WR_ID_W = $clog2(NUM_WR);

  // ===========================================================================
  // Read records
  // ===========================================================================

  // charged on error even after the frame's context has been released
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [FRAME_W-1:0] frame;
    logic [SLOT_W-1:0]  slot;
  } dma_rd_side_t;

  // one issued read burst, kept per ID until its last beat
  typedef struct packed {
    logic         last;  // last burst of its request
    dma_rd_side_t side;
  } dma_rd_burst_t;

  typedef struct packed {
    logic [RD_ID_W-1:0]     id;
    logic [BEAT_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len;
    logic [SLOT_W-1:0]      slot;
  } dma_ar_t;

  // ===========================================================================
  // Write records
  // ===========================================================================

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [SLOT_W-1:0] slot;
    logic [BY_W-1:0]   row;
    logic              row_last;
  } dma_wr_side_t;

  // one issued write burst, kept per ID until its response
  typedef struct packed {
    logic         last;  // last burst of its request
    dma_wr_side_t side;
  } dma_wr_burst_t;

  typedef struct packed {
    logic [WR_ID_W-1:0]     id;
    logic [BEAT_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len;
  } dma_aw_t;

  // write data owed for one granted burst, in address order
  typedef struct packed {
    logic [WR_ID_W-1:0]     id;
    logic [BURST_LEN_W-1:0] len;
  } dma_w_order_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } dma_w_t;

endpackage
