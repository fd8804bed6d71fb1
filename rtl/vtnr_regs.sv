// =============================================================================
// vtnr_regs.sv : APB4 register file with live and shadow sets
// =============================================================================

module vtnr_regs
  import vtnr_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // APB4 subordinate
  input  logic                   i_psel,
  input  logic                   i_penable,
  input  logic                   i_pwrite,
  input  logic [APB_ADDR_W-1:0]  i_paddr,
  input  logic [APB_DATA_W-1:0]  i_pwdata,
  input  logic [3:0]             i_pstrb,
  input  logic [2:0]             i_pprot,
  output logic [APB_DATA_W-1:0]  o_prdata,
  output logic                   o_pready,
  output logic                   o_pslverr,

  // live configuration and control
  output cfg_t                   o_cfg,
  output logic                   o_enable,
  output logic                   o_commit_pending,
  output logic                   o_flush_pending,
  input  logic                   i_commit_taken,
  input  logic                   i_commit_refused,
  input  logic                   i_flush_taken,

  // status
  input  logic [NUM_EVENTS-1:0]  i_events,
  input  logic                   i_active,
  input  logic [FRAME_W-1:0]     i_frame_count,
  input  err_info_t              i_read_err_info,
  input  err_info_t              i_write_err_info,
  output logic                   o_irq,

  // statistics read-out, data one cycle after the address
  output logic                   o_stats_rd,
  output logic [7:0]             o_stats_addr,
  input  logic [31:0]            i_stats_rdata
);

endmodule
