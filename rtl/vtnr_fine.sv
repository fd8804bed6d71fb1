// =============================================================================
// vtnr_fine.sv : fine motion estimator against frame t-1
// =============================================================================

module vtnr_fine
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t [NUM_CTX-1:0] i_ctx_table,

    // descriptors from the coarse estimator
    input  logic  i_desc_valid,
    output logic  o_desc_ready,
    input  desc_t i_desc,

    // descriptors to the composer, v1, SAD_0 and DEV set
    output logic  o_desc_valid,
    input  logic  i_desc_ready,
    output desc_t o_desc,

    // current block from the line buffer
    output logic              o_lb_req_valid,
    input  logic              i_lb_req_ready,
    output lb_req_t           o_lb_req,
    input  logic              i_lb_rsp_valid,
    input  logic [WORD_W-1:0] i_lb_rsp_data,

    // search window of frame t-1 from cache 0
    output logic       o_cache_req_valid,
    input  logic       i_cache_req_ready,
    output cache_req_t o_cache_req,
    input  logic       i_cache_rsp_valid,
    input  cache_rsp_t i_cache_rsp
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
  assign o_lb_req_valid    = 1'b0;
  assign o_lb_req          = '0;
  assign o_cache_req_valid = 1'b0;
  assign o_cache_req       = '0;

endmodule
