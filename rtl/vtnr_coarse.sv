// =============================================================================
// vtnr_coarse.sv : coarse motion estimator on decimated frames
// =============================================================================

module vtnr_coarse
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t         [  NUM_CTX-1:0] i_ctx_table,
    input slot_commit_t [NUM_SLOTS-1:0] i_slot_commit,

    // current decimated lines from the input stage, never stalled
    input logic      i_dec_valid,
    input dec_beat_t i_dec,

    // descriptors from the scheduler
    input  logic  i_desc_valid,
    output logic  o_desc_ready,
    input  desc_t i_desc,

    // descriptors to the fine estimator, coarse vector set
    output logic  o_desc_valid,
    input  logic  i_desc_ready,
    output desc_t o_desc,

    // fine search window of frame t-1, posted to cache 0
    output logic        o_post_valid,
    input  logic        i_post_ready,
    output cache_post_t o_post,

    // decimated band of frame t-1, DMA read requester RD_DEC
    output logic                     o_rd_req_valid,
    input  logic                     i_rd_req_ready,
    output dma_rd_req_t              o_rd_req,
    input  logic                     i_rd_valid,
    input  logic        [WORD_W-1:0] i_rd_data,
    input  logic                     i_rd_last,
    input  logic                     i_rd_err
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

  assign o_desc_valid   = valid_r;
  assign o_desc         = desc_r;
  assign o_post_valid   = 1'b0;
  assign o_post         = '0;
  assign o_rd_req_valid = 1'b0;
  assign o_rd_req       = '0;

endmodule
