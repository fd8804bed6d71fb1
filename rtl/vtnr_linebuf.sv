// =============================================================================
// vtnr_linebuf.sv : three-block-row line buffer and port arbiter
// =============================================================================

module vtnr_linebuf
  import vtnr_pkg::*;
(
  input  logic                           i_clk,
  input  logic                           i_rst_n,

  input  logic    [LB_PORTS-1:0]         i_req_valid,
  output logic    [LB_PORTS-1:0]         o_req_ready,
  input  lb_req_t [LB_PORTS-1:0]         i_req,

  // read data LB_RD_LATENCY cycles after the request is taken
  output logic    [LB_PORTS-1:0]         o_rsp_valid,
  output logic    [WORD_W-1:0]           o_rsp_data
);

endmodule
