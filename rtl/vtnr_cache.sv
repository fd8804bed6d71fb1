// =============================================================================
// vtnr_cache.sv : four per-reference tile caches
// =============================================================================

module vtnr_cache
  import vtnr_pkg::*;
(
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  input  ctx_t         [NUM_CTX-1:0]           i_ctx_table,
  input  slot_commit_t [NUM_SLOTS-1:0]         i_slot_commit,

  // window posts from the estimators
  input  logic         [NUM_REFS-1:0]          i_est_post_valid,
  output logic         [NUM_REFS-1:0]          o_est_post_ready,
  input  cache_post_t  [NUM_REFS-1:0]          i_est_post,

  // window posts from the warp
  input  logic         [NUM_REFS-1:0]          i_warp_post_valid,
  output logic         [NUM_REFS-1:0]          o_warp_post_ready,
  input  cache_post_t  [NUM_REFS-1:0]          i_warp_post,

  // estimator reads: fine estimator on reference 0, composer on 1 to 3
  input  logic         [NUM_REFS-1:0]          i_est_req_valid,
  output logic         [NUM_REFS-1:0]          o_est_req_ready,
  input  cache_req_t   [NUM_REFS-1:0]          i_est_req,
  output logic         [NUM_REFS-1:0]          o_est_rsp_valid,
  output cache_rsp_t   [NUM_REFS-1:0]          o_est_rsp,

  // warp reads
  input  logic         [NUM_REFS-1:0]          i_warp_req_valid,
  output logic         [NUM_REFS-1:0]          o_warp_req_ready,
  input  cache_req_t   [NUM_REFS-1:0]          i_warp_req,
  output logic         [NUM_REFS-1:0]          o_warp_rsp_valid,
  output cache_rsp_t   [NUM_REFS-1:0]          o_warp_rsp,

  // DMA read requesters 0 to 3
  output logic         [NUM_REFS-1:0]          o_rd_req_valid,
  input  logic         [NUM_REFS-1:0]          i_rd_req_ready,
  output dma_rd_req_t  [NUM_REFS-1:0]          o_rd_req,
  input  logic         [NUM_REFS-1:0]          i_rd_valid,
  input  logic         [WORD_W-1:0]            i_rd_data,
  input  logic                                 i_rd_last,
  input  logic                                 i_rd_err
);

endmodule
