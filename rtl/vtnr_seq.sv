// =============================================================================
// vtnr_seq.sv : frame sequencer, slot ring and block scheduler
// =============================================================================

module vtnr_seq
  import vtnr_pkg::*;
(
  input  logic                               i_clk,
  input  logic                               i_rst_n,

  // registers
  input  cfg_t                               i_cfg,
  input  logic                               i_enable,
  input  logic                               i_commit_pending,
  input  logic                               i_flush_pending,
  output logic                               o_commit_taken,
  output logic                               o_commit_refused,
  output logic                               o_flush_taken,
  output logic [NUM_EVENTS-1:0]              o_events,
  output logic                               o_active,
  output logic [FRAME_W-1:0]                 o_frame_count,
  output err_info_t                          o_read_err_info,
  output err_info_t                          o_write_err_info,

  // input stage
  input  logic                               i_sof_req,
  output logic                               o_sof_grant,
  output logic [CTX_W-1:0]                   o_sof_ctx,
  input  logic                               i_frame_end,
  input  logic [CTX_W-1:0]                   i_frame_end_ctx,
  input  logic                               i_frame_malformed,
  input  logic                               i_extra_lines,
  input  logic                               i_row_done,
  input  row_t                               i_row,
  input  logic                               i_bsum_valid,
  output logic                               o_bsum_ready,
  input  logic [SUM_W-1:0]                   i_bsum,

  // block scheduler
  output logic                               o_desc_valid,
  input  logic                               i_desc_ready,
  output desc_t                              o_desc,

  // pipeline progress
  input  logic                               i_scene_cut_valid,
  input  logic [CTX_W-1:0]                   i_scene_cut_ctx,
  input  logic                               i_scene_cut,
  input  logic                               i_frame_filtered,
  input  logic [CTX_W-1:0]                   i_frame_filtered_ctx,
  input  logic                               i_frame_emitted,
  input  logic [CTX_W-1:0]                   i_frame_emitted_ctx,

  // DMA
  input  logic                               i_rd_issue,
  input  logic [SLOT_W-1:0]                  i_rd_issue_slot,
  input  logic                               i_rd_done,
  input  logic [SLOT_W-1:0]                  i_rd_done_slot,
  input  logic                               i_rd_err_valid,
  input  dma_rd_err_t                        i_rd_err,
  input  logic                               i_wr_ack_valid,
  input  dma_wr_ack_t                        i_wr_ack,

  // shared state
  output ctx_t         [NUM_CTX-1:0]         o_ctx_table,
  output slot_commit_t [NUM_SLOTS-1:0]       o_slot_commit
);

endmodule
