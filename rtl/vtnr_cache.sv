// =============================================================================
// vtnr_cache.sv : four per-reference tile caches
// =============================================================================

module vtnr_cache
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t         [  NUM_CTX-1:0] i_ctx_table,
    input slot_commit_t [NUM_SLOTS-1:0] i_slot_commit,

    // slot allocated for writing, invalidates its tiles
    input logic              i_slot_alloc_valid,
    input logic [SLOT_W-1:0] i_slot_alloc,

    // window posts: coarse estimator on 0, composer on 1 to 3
    input  logic        [NUM_REFS-1:0] i_post_valid,
    output logic        [NUM_REFS-1:0] o_post_ready,
    input  cache_post_t [NUM_REFS-1:0] i_post,
    output handle_t     [NUM_REFS-1:0] o_post_handle,

    // estimator reads: fine estimator on reference 0, composer on 1 to 3
    input  logic       [NUM_REFS-1:0] i_est_req_valid,
    output logic       [NUM_REFS-1:0] o_est_req_ready,
    input  cache_req_t [NUM_REFS-1:0] i_est_req,
    output logic       [NUM_REFS-1:0] o_est_rsp_valid,
    output cache_rsp_t [NUM_REFS-1:0] o_est_rsp,

    // warp reads
    input  logic       [NUM_REFS-1:0] i_warp_req_valid,
    output logic       [NUM_REFS-1:0] o_warp_req_ready,
    input  cache_req_t [NUM_REFS-1:0] i_warp_req,
    output logic       [NUM_REFS-1:0] o_warp_rsp_valid,
    output cache_rsp_t [NUM_REFS-1:0] o_warp_rsp,

    // handle releases from the warp, oldest first
    input  logic    [NUM_REFS-1:0] i_release_valid,
    output logic    [NUM_REFS-1:0] o_release_ready,
    input  handle_t [NUM_REFS-1:0] i_release_handle,

    // DMA read requesters 0 to 3
    output logic        [NUM_REFS-1:0] o_rd_req_valid,
    input  logic        [NUM_REFS-1:0] i_rd_req_ready,
    output dma_rd_req_t [NUM_REFS-1:0] o_rd_req,
    input  logic        [NUM_REFS-1:0] i_rd_valid,
    input  logic        [  WORD_W-1:0] i_rd_data,
    input  logic                       i_rd_last,
    input  logic                       i_rd_err
);

  // ===========================================================================
  // Read data register
  // ===========================================================================

  logic [NUM_REFS-1:0] rd_valid_r;
  logic [  WORD_W-1:0] rd_data_r;
  logic                rd_last_r;
  logic                rd_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid != '0) begin
      rd_data_r <= i_rd_data;
      rd_last_r <= i_rd_last;
      rd_err_r  <= i_rd_err;
    end
  end

  // ===========================================================================
  // Reference caches
  // ===========================================================================

  for (genvar r = 0; r < NUM_REFS; r++) begin : g_ref
    vtnr_ref_cache #(
        .REF(r)
    ) u_ref_cache (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_ctx_table       (i_ctx_table),
        .i_slot_commit     (i_slot_commit),
        .i_slot_alloc_valid(i_slot_alloc_valid),
        .i_slot_alloc      (i_slot_alloc),
        .i_post_valid      (i_post_valid[r]),
        .o_post_ready      (o_post_ready[r]),
        .i_post            (i_post[r]),
        .o_post_handle     (o_post_handle[r]),
        .i_req_valid       ({i_warp_req_valid[r], i_est_req_valid[r]}),
        .o_req_ready       ({o_warp_req_ready[r], o_est_req_ready[r]}),
        .i_req             ({i_warp_req[r], i_est_req[r]}),
        .o_rsp_valid       ({o_warp_rsp_valid[r], o_est_rsp_valid[r]}),
        .o_rsp             ({o_warp_rsp[r], o_est_rsp[r]}),
        .i_release_valid   (i_release_valid[r]),
        .o_release_ready   (o_release_ready[r]),
        .i_release_handle  (i_release_handle[r]),
        .o_rd_req_valid    (o_rd_req_valid[r]),
        .i_rd_req_ready    (i_rd_req_ready[r]),
        .o_rd_req          (o_rd_req[r]),
        .i_rd_valid        (rd_valid_r[r]),
        .i_rd_data         (rd_data_r),
        .i_rd_last         (rd_last_r),
        .i_rd_err          (rd_err_r)
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_rd_valid));
`endif

endmodule
