// =============================================================================
// vtnr_warp.sv : bilinear quarter-pixel warp of four references
// =============================================================================

module vtnr_warp
  import vtnr_pkg::*;
(
  input  logic                               i_clk,
  input  logic                               i_rst_n,

  input  ctx_t        [NUM_CTX-1:0]          i_ctx_table,
  input  logic                               i_desc_valid,
  output logic                               o_desc_ready,
  input  desc_t                              i_desc,

  // tile cache, one port per reference
  output logic        [NUM_REFS-1:0]         o_post_valid,
  input  logic        [NUM_REFS-1:0]         i_post_ready,
  output cache_post_t [NUM_REFS-1:0]         o_post,
  output logic        [NUM_REFS-1:0]         o_cache_req_valid,
  input  logic        [NUM_REFS-1:0]         i_cache_req_ready,
  output cache_req_t  [NUM_REFS-1:0]         o_cache_req,
  input  logic        [NUM_REFS-1:0]         i_cache_rsp_valid,
  input  cache_rsp_t  [NUM_REFS-1:0]         i_cache_rsp,

  // current pixels
  output logic                               o_lb_req_valid,
  input  logic                               i_lb_req_ready,
  output lb_req_t                            o_lb_req,
  input  logic                               i_lb_rsp_valid,
  input  logic        [WORD_W-1:0]           i_lb_rsp_data,

  // candidates, two pixels a beat
  output logic                               o_beat_valid,
  input  logic                               i_beat_ready,
  output pix_beat_t                          o_beat
);

endmodule
