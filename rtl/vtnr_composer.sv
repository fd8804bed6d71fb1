// =============================================================================
// vtnr_composer.sv : motion-field composer for references 2 to 4
// =============================================================================

module vtnr_composer
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t         [  NUM_CTX-1:0] i_ctx_table,
    input slot_commit_t [NUM_SLOTS-1:0] i_slot_commit,

    // descriptors from the fine estimator
    input  logic  i_desc_valid,
    output logic  o_desc_ready,
    input  desc_t i_desc,

    // descriptors to the confidence unit, every vector and SAD set
    output logic  o_desc_valid,
    input  logic  i_desc_ready,
    output desc_t o_desc,

    // field band of frame t-1, DMA read requester RD_FIELD
    output logic                     o_rd_req_valid,
    input  logic                     i_rd_req_ready,
    output dma_rd_req_t              o_rd_req,
    input  logic                     i_rd_valid,
    input  logic        [WORD_W-1:0] i_rd_data,
    input  logic                     i_rd_last,
    input  logic                     i_rd_err,

    // refinement windows posted to caches 1 to 3 (reference indexes 1 to 3)
    output logic        [NUM_REFS-2:0] o_post_valid,
    input  logic        [NUM_REFS-2:0] i_post_ready,
    output cache_post_t [NUM_REFS-2:0] o_post,

    // current block from the line buffer
    output logic              o_lb_req_valid,
    input  logic              i_lb_req_ready,
    output lb_req_t           o_lb_req,
    input  logic              i_lb_rsp_valid,
    input  logic [WORD_W-1:0] i_lb_rsp_data,

    // refinement windows from caches 1 to 3
    output logic       [NUM_REFS-2:0] o_cache_req_valid,
    input  logic       [NUM_REFS-2:0] i_cache_req_ready,
    output cache_req_t [NUM_REFS-2:0] o_cache_req,
    input  logic       [NUM_REFS-2:0] i_cache_rsp_valid,
    input  cache_rsp_t [NUM_REFS-2:0] i_cache_rsp
);

  logic  valid_r;
  desc_t desc_r;

  assign o_desc_ready = !valid_r || i_desc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (o_desc_ready) begin
      valid_r <= i_desc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_desc_ready && i_desc_valid) begin
      desc_r <= i_desc;
    end
  end

  assign o_desc_valid      = valid_r;
  assign o_desc            = desc_r;
  assign o_rd_req_valid    = 1'b0;
  assign o_rd_req          = '0;
  assign o_post_valid      = '0;
  assign o_post            = '0;
  assign o_lb_req_valid    = 1'b0;
  assign o_lb_req          = '0;
  assign o_cache_req_valid = '0;
  assign o_cache_req       = '0;

endmodule
