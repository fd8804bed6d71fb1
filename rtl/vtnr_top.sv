// =============================================================================
// vtnr_top.sv : Villach-TNR temporal speckle-reduction engine
// =============================================================================

module vtnr_top
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Stream video in
    input  logic                  i_s_axis_tvalid,
    output logic                  o_s_axis_tready,
    input  logic [   PIXEL_W-1:0] i_s_axis_tdata,
    input  logic [TUSER_IN_W-1:0] i_s_axis_tuser,
    input  logic                  i_s_axis_tlast,

    // AXI4-Stream video out
    output logic               o_m_axis_tvalid,
    input  logic               i_m_axis_tready,
    output logic [PIXEL_W-1:0] o_m_axis_tdata,
    output logic               o_m_axis_tuser,
    output logic               o_m_axis_tlast,

    // AXI4 manager
    output logic [  AXI_ID_W-1:0] o_m_axi_awid,
    output logic [    ADDR_W-1:0] o_m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_m_axi_awlen,
    output logic [           2:0] o_m_axi_awsize,
    output logic [           1:0] o_m_axi_awburst,
    output logic                  o_m_axi_awlock,
    output logic [           3:0] o_m_axi_awcache,
    output logic [           2:0] o_m_axi_awprot,
    output logic [           3:0] o_m_axi_awqos,
    output logic                  o_m_axi_awvalid,
    input  logic                  i_m_axi_awready,
    output logic [AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic                  o_m_axi_wlast,
    output logic                  o_m_axi_wvalid,
    input  logic                  i_m_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [           1:0] i_m_axi_bresp,
    input  logic                  i_m_axi_bvalid,
    output logic                  o_m_axi_bready,
    output logic [  AXI_ID_W-1:0] o_m_axi_arid,
    output logic [    ADDR_W-1:0] o_m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_m_axi_arlen,
    output logic [           2:0] o_m_axi_arsize,
    output logic [           1:0] o_m_axi_arburst,
    output logic                  o_m_axi_arlock,
    output logic [           3:0] o_m_axi_arcache,
    output logic [           2:0] o_m_axi_arprot,
    output logic [           3:0] o_m_axi_arqos,
    output logic                  o_m_axi_arvalid,
    input  logic                  i_m_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic [           1:0] i_m_axi_rresp,
    input  logic                  i_m_axi_rlast,
    input  logic                  i_m_axi_rvalid,
    output logic                  o_m_axi_rready,

    // APB4 registers
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    // level interrupt
    output logic o_irq
);

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // registers and sequencer
  cfg_t                                      live_cfg;
  logic                                      enable;
  logic                                      commit_pending;
  logic                                      flush_pending;
  logic                                      commit_taken;
  logic                                      commit_refused;
  logic                                      flush_taken;
  logic         [NUM_EVENTS-1:0]             events;
  logic         [NUM_EVENTS-1:0]             reg_events;
  logic                                      active;
  logic         [   FRAME_W-1:0]             frame_count;
  err_info_t                                 read_err_info;
  err_info_t                                 write_err_info;
  logic                                      stats_rd;
  logic         [           7:0]             stats_addr;
  logic         [          31:0]             stats_rdata;
  logic                                      stats_ready;

  ctx_t         [   NUM_CTX-1:0]             ctx_table;
  slot_commit_t [ NUM_SLOTS-1:0]             slot_commit;
  logic                                      slot_alloc_valid;
  logic         [    SLOT_W-1:0]             slot_alloc;

  // input stage
  logic                                      sof_req;
  logic         [   STEER_W-1:0]             sof_steer;
  logic                                      sof_grant;
  logic         [     CTX_W-1:0]             sof_ctx;
  logic                                      frame_end;
  logic         [     CTX_W-1:0]             frame_end_ctx;
  logic                                      frame_malformed;
  logic                                      extra_lines;
  logic                                      row_done;
  row_t                                      row_done_info;
  logic                                      bsum_valid;
  logic                                      bsum_ready;
  logic         [     SUM_W-1:0]             bsum;
  logic                                      px_sent;
  logic         [ LINESEQ_W-1:0]             emit_lines;
  logic         [ LINESEQ_W-1:0]             wo_lines;

  // block chain
  logic                                      sched_valid;
  logic                                      sched_ready;
  desc_t                                     sched_desc;
  logic                                      dec_valid;
  dec_beat_t                                 dec_beat;
  logic                                      coarse_valid;
  logic                                      coarse_ready;
  desc_t                                     coarse_desc;
  logic                                      fine_valid;
  logic                                      fine_ready;
  desc_t                                     fine_desc;
  logic                                      comp_valid;
  logic                                      comp_ready;
  desc_t                                     comp_desc;
  logic                                      conf_valid;
  logic                                      conf_ready;
  desc_t                                     conf_desc;
  logic                                      field_valid;
  logic                                      field_ready;
  field_item_t                               field_item;
  logic                                      joined_valid;
  logic                                      joined_ready;
  field_item_t                               joined_item;
  logic                                      rec_valid;
  logic                                      rec_ready;
  block_rec_t                                rec;
  logic                                      stat_valid;
  logic                                      stat_ready;
  block_rec_t                                stat;
  logic                                      scene_cut_valid;
  logic         [     CTX_W-1:0]             scene_cut_ctx;
  logic                                      scene_cut;
  logic                                      beat_valid;
  logic                                      beat_ready;
  pix_beat_t                                 beat;
  logic                                      row_start;
  row_t                                      row_start_info;
  wb_progress_t                              wb_progress;
  logic                                      frame_filtered;
  logic         [     CTX_W-1:0]             frame_filtered_ctx;
  logic                                      px_valid;
  logic                                      px_ready;
  px_t                                       px;
  logic                                      frame_sent;
  logic         [     CTX_W-1:0]             frame_sent_ctx;
  wo_progress_t                              wo_progress;

  // line buffer
  logic         [  LB_PORTS-1:0]             lb_req_valid;
  logic         [  LB_PORTS-1:0]             lb_req_ready;
  lb_req_t      [  LB_PORTS-1:0]             lb_req;
  logic         [  LB_PORTS-1:0]             lb_rsp_valid;
  logic         [    WORD_W-1:0]             lb_rsp_data;

  // tile cache
  logic         [  NUM_REFS-1:0]             post_valid;
  logic         [  NUM_REFS-1:0]             post_ready;
  cache_post_t  [  NUM_REFS-1:0]             post;
  handle_t      [  NUM_REFS-1:0]             post_handle;
  logic         [  NUM_REFS-1:0]             release_valid;
  logic         [  NUM_REFS-1:0]             release_ready;
  handle_t      [  NUM_REFS-1:0]             release_handle;
  logic         [  NUM_REFS-1:0]             est_req_valid;
  logic         [  NUM_REFS-1:0]             est_req_ready;
  cache_req_t   [  NUM_REFS-1:0]             est_req;
  logic         [  NUM_REFS-1:0]             est_rsp_valid;
  cache_rsp_t   [  NUM_REFS-1:0]             est_rsp;
  logic         [  NUM_REFS-1:0]             warp_req_valid;
  logic         [  NUM_REFS-1:0]             warp_req_ready;
  cache_req_t   [  NUM_REFS-1:0]             warp_req;
  logic         [  NUM_REFS-1:0]             warp_rsp_valid;
  cache_rsp_t   [  NUM_REFS-1:0]             warp_rsp;

  // DMA
  logic         [    NUM_RD-1:0]             rd_req_valid;
  logic         [    NUM_RD-1:0]             rd_req_ready;
  dma_rd_req_t  [    NUM_RD-1:0]             rd_req;
  logic         [    NUM_RD-1:0]             rd_valid;
  logic         [    WORD_W-1:0]             rd_data;
  logic                                      rd_last;
  logic                                      rd_err;
  logic         [    NUM_WR-1:0]             wr_req_valid;
  logic         [    NUM_WR-1:0]             wr_req_ready;
  dma_wr_req_t  [    NUM_WR-1:0]             wr_req;
  logic         [    NUM_WR-1:0]             wr_data_valid;
  logic         [    NUM_WR-1:0]             wr_data_ready;
  logic         [    NUM_WR-1:0][WORD_W-1:0] wr_data;
  logic                                      rd_issue;
  logic         [    SLOT_W-1:0]             rd_issue_slot;
  logic                                      rd_done;
  logic         [    SLOT_W-1:0]             rd_done_slot;
  logic                                      rd_err_valid;
  dma_rd_err_t                               rd_err_info;
  logic                                      wr_ack_valid;
  dma_wr_ack_t                               wr_ack;

  // ===========================================================================
  // Registers and frame sequencer
  // ===========================================================================

  vtnr_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_apb_psel),
      .i_penable       (i_apb_penable),
      .i_pwrite        (i_apb_pwrite),
      .i_paddr         (i_apb_paddr),
      .i_pwdata        (i_apb_pwdata),
      .i_pstrb         (i_apb_pstrb),
      .i_pprot         (i_apb_pprot),
      .o_prdata        (o_apb_prdata),
      .o_pready        (o_apb_pready),
      .o_pslverr       (o_apb_pslverr),
      .o_cfg           (live_cfg),
      .o_enable        (enable),
      .o_commit_pending(commit_pending),
      .o_flush_pending (flush_pending),
      .i_commit_taken  (commit_taken),
      .i_commit_refused(commit_refused),
      .i_flush_taken   (flush_taken),
      .i_events        (reg_events),
      .i_active        (active),
      .i_frame_count   (frame_count),
      .i_read_err_info (read_err_info),
      .i_write_err_info(write_err_info),
      .o_irq           (o_irq),
      .o_stats_rd      (stats_rd),
      .o_stats_addr    (stats_addr),
      .i_stats_rdata   (stats_rdata)
  );

  // the statistics unit raises its own event beside the sequencer's
  always_comb begin
    reg_events                 = events;
    reg_events[EV_STATS_READY] = events[EV_STATS_READY] || stats_ready;
  end

  vtnr_seq u_seq (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (live_cfg),
      .i_enable            (enable),
      .i_commit_pending    (commit_pending),
      .i_flush_pending     (flush_pending),
      .o_commit_taken      (commit_taken),
      .o_commit_refused    (commit_refused),
      .o_flush_taken       (flush_taken),
      .o_events            (events),
      .o_active            (active),
      .o_frame_count       (frame_count),
      .o_read_err_info     (read_err_info),
      .o_write_err_info    (write_err_info),
      .i_sof_req           (sof_req),
      .i_sof_steer         (sof_steer),
      .o_sof_grant         (sof_grant),
      .o_sof_ctx           (sof_ctx),
      .i_frame_end         (frame_end),
      .i_frame_end_ctx     (frame_end_ctx),
      .i_frame_malformed   (frame_malformed),
      .i_extra_lines       (extra_lines),
      .i_row_done          (row_done),
      .i_row               (row_done_info),
      .i_bsum_valid        (bsum_valid),
      .o_bsum_ready        (bsum_ready),
      .i_bsum              (bsum),
      .o_desc_valid        (sched_valid),
      .i_desc_ready        (sched_ready),
      .o_desc              (sched_desc),
      .i_scene_cut_valid   (scene_cut_valid),
      .i_scene_cut_ctx     (scene_cut_ctx),
      .i_scene_cut         (scene_cut),
      .i_frame_filtered    (frame_filtered),
      .i_frame_filtered_ctx(frame_filtered_ctx),
      .i_frame_emitted     (frame_sent),
      .i_frame_emitted_ctx (frame_sent_ctx),
      .i_rd_issue          (rd_issue),
      .i_rd_issue_slot     (rd_issue_slot),
      .i_rd_done           (rd_done),
      .i_rd_done_slot      (rd_done_slot),
      .i_rd_err_valid      (rd_err_valid),
      .i_rd_err            (rd_err_info),
      .i_wr_ack_valid      (wr_ack_valid),
      .i_wr_ack            (wr_ack),
      .o_ctx_table         (ctx_table),
      .o_slot_commit       (slot_commit),
      .o_slot_alloc_valid  (slot_alloc_valid),
      .o_slot_alloc        (slot_alloc)
  );

  // ===========================================================================
  // AXI4 DMA
  // ===========================================================================

  vtnr_dma u_dma (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_req_valid (rd_req_valid),
      .o_rd_req_ready (rd_req_ready),
      .i_rd_req       (rd_req),
      .o_rd_valid     (rd_valid),
      .o_rd_data      (rd_data),
      .o_rd_last      (rd_last),
      .o_rd_err       (rd_err),
      .i_wr_req_valid (wr_req_valid),
      .o_wr_req_ready (wr_req_ready),
      .i_wr_req       (wr_req),
      .i_wr_data_valid(wr_data_valid),
      .o_wr_data_ready(wr_data_ready),
      .i_wr_data      (wr_data),
      .o_rd_issue     (rd_issue),
      .o_rd_issue_slot(rd_issue_slot),
      .o_rd_done      (rd_done),
      .o_rd_done_slot (rd_done_slot),
      .o_rd_err_valid (rd_err_valid),
      .o_rd_err_info  (rd_err_info),
      .o_wr_ack_valid (wr_ack_valid),
      .o_wr_ack       (wr_ack),
      .o_awid         (o_m_axi_awid),
      .o_awaddr       (o_m_axi_awaddr),
      .o_awlen        (o_m_axi_awlen),
      .o_awsize       (o_m_axi_awsize),
      .o_awburst      (o_m_axi_awburst),
      .o_awlock       (o_m_axi_awlock),
      .o_awcache      (o_m_axi_awcache),
      .o_awprot       (o_m_axi_awprot),
      .o_awqos        (o_m_axi_awqos),
      .o_awvalid      (o_m_axi_awvalid),
      .i_awready      (i_m_axi_awready),
      .o_wdata        (o_m_axi_wdata),
      .o_wstrb        (o_m_axi_wstrb),
      .o_wlast        (o_m_axi_wlast),
      .o_wvalid       (o_m_axi_wvalid),
      .i_wready       (i_m_axi_wready),
      .i_bid          (i_m_axi_bid),
      .i_bresp        (i_m_axi_bresp),
      .i_bvalid       (i_m_axi_bvalid),
      .o_bready       (o_m_axi_bready),
      .o_arid         (o_m_axi_arid),
      .o_araddr       (o_m_axi_araddr),
      .o_arlen        (o_m_axi_arlen),
      .o_arsize       (o_m_axi_arsize),
      .o_arburst      (o_m_axi_arburst),
      .o_arlock       (o_m_axi_arlock),
      .o_arcache      (o_m_axi_arcache),
      .o_arprot       (o_m_axi_arprot),
      .o_arqos        (o_m_axi_arqos),
      .o_arvalid      (o_m_axi_arvalid),
      .i_arready      (i_m_axi_arready),
      .i_rid          (i_m_axi_rid),
      .i_rdata        (i_m_axi_rdata),
      .i_rresp        (i_m_axi_rresp),
      .i_rlast        (i_m_axi_rlast),
      .i_rvalid       (i_m_axi_rvalid),
      .o_rready       (o_m_axi_rready)
  );

  // ===========================================================================
  // Input stage, line buffer and history write-out
  // ===========================================================================

  vtnr_input u_input (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s_tvalid       (i_s_axis_tvalid),
      .o_s_tready       (o_s_axis_tready),
      .i_s_tdata        (i_s_axis_tdata),
      .i_s_tuser        (i_s_axis_tuser),
      .i_s_tlast        (i_s_axis_tlast),
      .i_enable         (enable),
      .i_cfg_ready      (commit_pending || active),
      .o_sof_req        (sof_req),
      .o_sof_steer      (sof_steer),
      .i_sof_grant      (sof_grant),
      .i_sof_ctx        (sof_ctx),
      .i_ctx_table      (ctx_table),
      .o_frame_end      (frame_end),
      .o_frame_end_ctx  (frame_end_ctx),
      .o_frame_malformed(frame_malformed),
      .o_extra_lines    (extra_lines),
      .o_row_done       (row_done),
      .o_row            (row_done_info),
      .o_bsum_valid     (bsum_valid),
      .i_bsum_ready     (bsum_ready),
      .o_bsum           (bsum),
      .o_lb_req_valid   (lb_req_valid[LB_IN_WR]),
      .i_lb_req_ready   (lb_req_ready[LB_IN_WR]),
      .o_lb_req         (lb_req[LB_IN_WR]),
      .i_emit_lines     (emit_lines),
      .i_wo_lines       (wo_lines),
      .i_px_sent        (px_sent),
      .o_dec_req_valid  (wr_req_valid[WR_DEC]),
      .i_dec_req_ready  (wr_req_ready[WR_DEC]),
      .o_dec_req        (wr_req[WR_DEC]),
      .o_dec_data_valid (wr_data_valid[WR_DEC]),
      .i_dec_data_ready (wr_data_ready[WR_DEC]),
      .o_dec_data       (wr_data[WR_DEC]),
      .o_cur_dec_valid  (dec_valid),
      .o_cur_dec        (dec_beat)
  );

  vtnr_linebuf u_linebuf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req_valid(lb_req_valid),
      .o_req_ready(lb_req_ready),
      .i_req      (lb_req),
      .o_rsp_valid(lb_rsp_valid),
      .o_rsp_data (lb_rsp_data)
  );

  vtnr_writeout u_writeout (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx_table     (ctx_table),
      .i_row_done      (row_done),
      .i_row           (row_done_info),
      .o_lb_req_valid  (lb_req_valid[LB_WO_RD]),
      .i_lb_req_ready  (lb_req_ready[LB_WO_RD]),
      .o_lb_req        (lb_req[LB_WO_RD]),
      .i_lb_rsp_valid  (lb_rsp_valid[LB_WO_RD]),
      .i_lb_rsp_data   (lb_rsp_data),
      .o_progress      (wo_progress),
      .o_lines_released(wo_lines),
      .o_wr_req_valid  (wr_req_valid[WR_STRIP]),
      .i_wr_req_ready  (wr_req_ready[WR_STRIP]),
      .o_wr_req        (wr_req[WR_STRIP]),
      .o_wr_data_valid (wr_data_valid[WR_STRIP]),
      .i_wr_data_ready (wr_data_ready[WR_STRIP]),
      .o_wr_data       (wr_data[WR_STRIP])
  );

  // ===========================================================================
  // Reference tile cache
  // ===========================================================================

  vtnr_cache u_cache (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ctx_table       (ctx_table),
      .i_slot_commit     (slot_commit),
      .i_slot_alloc_valid(slot_alloc_valid),
      .i_slot_alloc      (slot_alloc),
      .i_post_valid      (post_valid),
      .o_post_ready      (post_ready),
      .i_post            (post),
      .o_post_handle     (post_handle),
      .i_est_req_valid   (est_req_valid),
      .o_est_req_ready   (est_req_ready),
      .i_est_req         (est_req),
      .o_est_rsp_valid   (est_rsp_valid),
      .o_est_rsp         (est_rsp),
      .i_warp_req_valid  (warp_req_valid),
      .o_warp_req_ready  (warp_req_ready),
      .i_warp_req        (warp_req),
      .o_warp_rsp_valid  (warp_rsp_valid),
      .o_warp_rsp        (warp_rsp),
      .i_release_valid   (release_valid),
      .o_release_ready   (release_ready),
      .i_release_handle  (release_handle),
      .o_rd_req_valid    (rd_req_valid[RD_REF0+:NUM_REFS]),
      .i_rd_req_ready    (rd_req_ready[RD_REF0+:NUM_REFS]),
      .o_rd_req          (rd_req[RD_REF0+:NUM_REFS]),
      .i_rd_valid        (rd_valid[RD_REF0+:NUM_REFS]),
      .i_rd_data         (rd_data),
      .i_rd_last         (rd_last),
      .i_rd_err          (rd_err)
  );

  // ===========================================================================
  // Motion estimators and composer
  // ===========================================================================

  vtnr_coarse u_coarse (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx_table   (ctx_table),
      .i_slot_commit (slot_commit),
      .i_dec_valid   (dec_valid),
      .i_dec         (dec_beat),
      .i_desc_valid  (sched_valid),
      .o_desc_ready  (sched_ready),
      .i_desc        (sched_desc),
      .o_desc_valid  (coarse_valid),
      .i_desc_ready  (coarse_ready),
      .o_desc        (coarse_desc),
      .o_post_valid  (post_valid[0]),
      .i_post_ready  (post_ready[0]),
      .o_post        (post[0]),
      .i_post_handle (post_handle[0]),
      .o_rd_req_valid(rd_req_valid[RD_DEC]),
      .i_rd_req_ready(rd_req_ready[RD_DEC]),
      .o_rd_req      (rd_req[RD_DEC]),
      .i_rd_valid    (rd_valid[RD_DEC]),
      .i_rd_data     (rd_data),
      .i_rd_last     (rd_last),
      .i_rd_err      (rd_err)
  );

  vtnr_fine u_fine (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx_table      (ctx_table),
      .i_desc_valid     (coarse_valid),
      .o_desc_ready     (coarse_ready),
      .i_desc           (coarse_desc),
      .o_desc_valid     (fine_valid),
      .i_desc_ready     (fine_ready),
      .o_desc           (fine_desc),
      .o_lb_req_valid   (lb_req_valid[LB_FINE_RD]),
      .i_lb_req_ready   (lb_req_ready[LB_FINE_RD]),
      .o_lb_req         (lb_req[LB_FINE_RD]),
      .i_lb_rsp_valid   (lb_rsp_valid[LB_FINE_RD]),
      .i_lb_rsp_data    (lb_rsp_data),
      .o_cache_req_valid(est_req_valid[0]),
      .i_cache_req_ready(est_req_ready[0]),
      .o_cache_req      (est_req[0]),
      .i_cache_rsp_valid(est_rsp_valid[0]),
      .i_cache_rsp      (est_rsp[0])
  );

  vtnr_composer u_composer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx_table      (ctx_table),
      .i_slot_commit    (slot_commit),
      .i_desc_valid     (fine_valid),
      .o_desc_ready     (fine_ready),
      .i_desc           (fine_desc),
      .o_desc_valid     (comp_valid),
      .i_desc_ready     (comp_ready),
      .o_desc           (comp_desc),
      .o_rd_req_valid   (rd_req_valid[RD_FIELD]),
      .i_rd_req_ready   (rd_req_ready[RD_FIELD]),
      .o_rd_req         (rd_req[RD_FIELD]),
      .i_rd_valid       (rd_valid[RD_FIELD]),
      .i_rd_data        (rd_data),
      .i_rd_last        (rd_last),
      .i_rd_err         (rd_err),
      .o_post_valid     (post_valid[NUM_REFS-1:1]),
      .i_post_ready     (post_ready[NUM_REFS-1:1]),
      .o_post           (post[NUM_REFS-1:1]),
      .i_post_handle    (post_handle[NUM_REFS-1:1]),
      .o_lb_req_valid   (lb_req_valid[LB_COMP_RD]),
      .i_lb_req_ready   (lb_req_ready[LB_COMP_RD]),
      .o_lb_req         (lb_req[LB_COMP_RD]),
      .i_lb_rsp_valid   (lb_rsp_valid[LB_COMP_RD]),
      .i_lb_rsp_data    (lb_rsp_data),
      .o_cache_req_valid(est_req_valid[NUM_REFS-1:1]),
      .i_cache_req_ready(est_req_ready[NUM_REFS-1:1]),
      .o_cache_req      (est_req[NUM_REFS-1:1]),
      .i_cache_rsp_valid(est_rsp_valid[NUM_REFS-1:1]),
      .i_cache_rsp      (est_rsp[NUM_REFS-1:1])
  );

  // ===========================================================================
  // Confidence, warp, filter and emitter
  // ===========================================================================

  vtnr_confidence u_confidence (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx_table      (ctx_table),
      .i_desc_valid     (comp_valid),
      .o_desc_ready     (comp_ready),
      .i_desc           (comp_desc),
      .o_desc_valid     (conf_valid),
      .i_desc_ready     (conf_ready),
      .o_desc           (conf_desc),
      .o_field_valid    (field_valid),
      .i_field_ready    (field_ready),
      .o_field          (field_item),
      .o_scene_cut_valid(scene_cut_valid),
      .o_scene_cut_ctx  (scene_cut_ctx),
      .o_scene_cut      (scene_cut)
  );

  vtnr_field_join u_field_join (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_item_valid(field_valid),
      .o_item_ready(field_ready),
      .i_item      (field_item),
      .i_rec_valid (rec_valid),
      .o_rec_ready (rec_ready),
      .i_rec       (rec),
      .o_item_valid(joined_valid),
      .i_item_ready(joined_ready),
      .o_item      (joined_item),
      .o_stat_valid(stat_valid),
      .i_stat_ready(stat_ready),
      .o_stat      (stat)
  );

  vtnr_field_writer u_field_writer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx_table    (ctx_table),
      .i_item_valid   (joined_valid),
      .o_item_ready   (joined_ready),
      .i_item         (joined_item),
      .o_wr_req_valid (wr_req_valid[WR_FIELD]),
      .i_wr_req_ready (wr_req_ready[WR_FIELD]),
      .o_wr_req       (wr_req[WR_FIELD]),
      .o_wr_data_valid(wr_data_valid[WR_FIELD]),
      .i_wr_data_ready(wr_data_ready[WR_FIELD]),
      .o_wr_data      (wr_data[WR_FIELD])
  );

  vtnr_warp u_warp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx_table      (ctx_table),
      .i_desc_valid     (conf_valid),
      .o_desc_ready     (conf_ready),
      .i_desc           (conf_desc),
      .o_cache_req_valid(warp_req_valid),
      .i_cache_req_ready(warp_req_ready),
      .o_cache_req      (warp_req),
      .i_cache_rsp_valid(warp_rsp_valid),
      .i_cache_rsp      (warp_rsp),
      .o_release_valid  (release_valid),
      .i_release_ready  (release_ready),
      .o_release_handle (release_handle),
      .o_lb_req_valid   (lb_req_valid[LB_WARP_RD]),
      .i_lb_req_ready   (lb_req_ready[LB_WARP_RD]),
      .o_lb_req         (lb_req[LB_WARP_RD]),
      .i_lb_rsp_valid   (lb_rsp_valid[LB_WARP_RD]),
      .i_lb_rsp_data    (lb_rsp_data),
      .o_beat_valid     (beat_valid),
      .i_beat_ready     (beat_ready),
      .o_beat           (beat),
      .o_rec_valid      (rec_valid),
      .i_rec_ready      (rec_ready),
      .o_rec            (rec)
  );

  vtnr_stats u_stats (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx_table      (ctx_table),
      .i_rec_valid      (stat_valid),
      .o_rec_ready      (stat_ready),
      .i_rec            (stat),
      .i_scene_cut_valid(scene_cut_valid),
      .i_scene_cut_ctx  (scene_cut_ctx),
      .i_scene_cut      (scene_cut),
      .i_rd             (stats_rd),
      .i_addr           (stats_addr),
      .o_rdata          (stats_rdata),
      .o_ready_event    (stats_ready)
  );

  vtnr_filter u_filter (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_ctx_table         (ctx_table),
      .i_beat_valid        (beat_valid),
      .o_beat_ready        (beat_ready),
      .i_beat              (beat),
      .i_wo_progress       (wo_progress),
      .o_lb_req_valid      (lb_req_valid[LB_WB_WR]),
      .i_lb_req_ready      (lb_req_ready[LB_WB_WR]),
      .o_lb_req            (lb_req[LB_WB_WR]),
      .o_row_start         (row_start),
      .o_row               (row_start_info),
      .o_wb_progress       (wb_progress),
      .o_frame_filtered    (frame_filtered),
      .o_frame_filtered_ctx(frame_filtered_ctx)
  );

  vtnr_emitter u_emitter (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx_table     (ctx_table),
      .i_row_valid     (row_start),
      .i_row           (row_start_info),
      .i_wb_progress   (wb_progress),
      .o_lb_req_valid  (lb_req_valid[LB_EMIT_RD]),
      .i_lb_req_ready  (lb_req_ready[LB_EMIT_RD]),
      .o_lb_req        (lb_req[LB_EMIT_RD]),
      .i_lb_rsp_valid  (lb_rsp_valid[LB_EMIT_RD]),
      .i_lb_rsp_data   (lb_rsp_data),
      .o_px_valid      (px_valid),
      .i_px_ready      (px_ready),
      .o_px            (px),
      .o_lines_released(emit_lines)
  );

  // ===========================================================================
  // Spatial filter and video out
  // ===========================================================================

  vtnr_spatial u_spatial (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx_table     (ctx_table),
      .i_px_valid      (px_valid),
      .o_px_ready      (px_ready),
      .i_px            (px),
      .o_m_tvalid      (o_m_axis_tvalid),
      .i_m_tready      (i_m_axis_tready),
      .o_m_tdata       (o_m_axis_tdata),
      .o_m_tuser       (o_m_axis_tuser),
      .o_m_tlast       (o_m_axis_tlast),
      .o_px_sent       (px_sent),
      .o_frame_sent    (frame_sent),
      .o_frame_sent_ctx(frame_sent_ctx)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned RD_COUNT_W = $clog2(MAX_RD_OUTSTANDING + 2);
  localparam int unsigned WR_COUNT_W = $clog2(MAX_WR_OUTSTANDING + 2);

  // reset state of the ports
  a_reset_outputs_low :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_s_axis_tready && !o_m_axis_tvalid && !o_m_axi_awvalid && !o_m_axi_wvalid
      && !o_m_axi_arvalid);

  a_reset_flop_outputs_low :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_m_axi_bready && !o_m_axi_rready && !o_irq);

  // video out handshake
  a_video_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axis_tvalid && !i_m_axis_tready |=> o_m_axis_tvalid
      && $stable(
      o_m_axis_tdata
  ) && $stable(
      o_m_axis_tuser
  ) && $stable(
      o_m_axis_tlast
  ));

  // Frames leave in the order their first rows start write-back, so a queue
  // of context tags taken from those rows names the frame at the output.
  logic [NUM_CTX-1:0][CTX_W-1:0] out_ctx_q;
  logic [  CTX_W-1:0]            out_ctx_wr_r;
  logic [  CTX_W-1:0]            out_ctx_rd_r;
  logic [    CTX_W:0]            out_ctx_count_r;
  logic [  CTX_W-1:0]            out_ctx;
  logic [  CTX_W-1:0]            out_ctx_done_r;
  logic [  DIM_W-1:0]            out_width;
  logic [  DIM_W-1:0]            out_height;
  logic [  DIM_W-1:0]            out_x_r;
  logic [  DIM_W-1:0]            out_y_r;
  logic                          out_take;
  logic                          out_row_first;
  logic                          out_frame_last;

  assign out_take       = o_m_axis_tvalid && i_m_axis_tready;
  assign out_row_first  = row_start && (row_start_info.by == '0);
  assign out_ctx        = out_ctx_q[out_ctx_rd_r];
  assign out_width      = ctx_table[out_ctx].cfg.width;
  assign out_height     = ctx_table[out_ctx].cfg.height;
  assign out_frame_last = (out_x_r == out_width - 1'b1) && (out_y_r == out_height - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_ctx_wr_r    <= '0;
      out_ctx_rd_r    <= '0;
      out_ctx_count_r <= '0;
      out_ctx_done_r  <= '0;
      out_x_r         <= '0;
      out_y_r         <= '0;
    end else begin
      if (out_row_first) begin
        out_ctx_wr_r <= out_ctx_wr_r + 1'b1;
      end
      if (out_take && out_frame_last) begin
        out_ctx_rd_r   <= out_ctx_rd_r + 1'b1;
        out_ctx_done_r <= out_ctx;
      end
      out_ctx_count_r <= out_ctx_count_r + (CTX_W + 1)'(out_row_first)
                       - (CTX_W + 1)'(out_take && out_frame_last);
      if (out_take) begin
        if (out_x_r == out_width - 1'b1) begin
          out_x_r <= '0;
          out_y_r <= out_frame_last ? '0 : out_y_r + 1'b1;
        end else begin
          out_x_r <= out_x_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_row_first) begin
      out_ctx_q[out_ctx_wr_r] <= row_start_info.ctx;
    end
  end

  a_video_out_frame_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axis_tvalid |-> out_ctx_count_r != '0);
  a_video_out_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_row_first |-> 32'(out_ctx_count_r) < NUM_CTX);
  a_video_out_tuser :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axis_tvalid |-> o_m_axis_tuser == ((out_x_r == '0) && (out_y_r == '0)));
  a_video_out_tlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axis_tvalid |-> o_m_axis_tlast == (out_x_r == out_width - 1'b1));
  a_video_out_frame_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_take && out_frame_last |=> frame_sent && frame_sent_ctx == out_ctx_done_r);
  a_video_out_px_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_take |=> px_sent);
  a_video_out_frame_sent_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_sent |-> $past(
      out_take && out_frame_last
  ));

  // AXI4 bursts outstanding
  logic [RD_COUNT_W-1:0] rd_outstanding_r;
  logic [WR_COUNT_W-1:0] wr_outstanding_r;
  logic                  ar_take;
  logic                  r_last_take;
  logic                  aw_take;
  logic                  b_take;

  assign ar_take     = o_m_axi_arvalid && i_m_axi_arready;
  assign r_last_take = i_m_axi_rvalid && o_m_axi_rready && i_m_axi_rlast;
  assign aw_take     = o_m_axi_awvalid && i_m_axi_awready;
  assign b_take      = i_m_axi_bvalid && o_m_axi_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_outstanding_r <= '0;
      wr_outstanding_r <= '0;
    end else begin
      rd_outstanding_r <= rd_outstanding_r + RD_COUNT_W'(ar_take) - RD_COUNT_W'(r_last_take);
      wr_outstanding_r <= wr_outstanding_r + WR_COUNT_W'(aw_take) - WR_COUNT_W'(b_take);
    end
  end

  a_axi_rd_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(rd_outstanding_r) <= MAX_RD_OUTSTANDING);
  a_axi_wr_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(wr_outstanding_r) <= MAX_WR_OUTSTANDING);
  a_axi_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_last_take |-> rd_outstanding_r != '0);
  a_axi_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take |-> wr_outstanding_r != '0);

  // AXI4 manager channels held until taken
  a_axi_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid
      && $stable(
      o_m_axi_awid
  ) && $stable(
      o_m_axi_awaddr
  ) && $stable(
      o_m_axi_awlen
  ) && $stable(
      o_m_axi_awsize
  ) && $stable(
      o_m_axi_awburst
  ) && $stable(
      o_m_axi_awlock
  ) && $stable(
      o_m_axi_awcache
  ) && $stable(
      o_m_axi_awprot
  ) && $stable(
      o_m_axi_awqos
  ));
  a_axi_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid
      && $stable(
      o_m_axi_wdata
  ) && $stable(
      o_m_axi_wstrb
  ) && $stable(
      o_m_axi_wlast
  ));
  a_axi_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_arvalid && !i_m_axi_arready |=> o_m_axi_arvalid
      && $stable(
      o_m_axi_arid
  ) && $stable(
      o_m_axi_araddr
  ) && $stable(
      o_m_axi_arlen
  ) && $stable(
      o_m_axi_arsize
  ) && $stable(
      o_m_axi_arburst
  ) && $stable(
      o_m_axi_arlock
  ) && $stable(
      o_m_axi_arcache
  ) && $stable(
      o_m_axi_arprot
  ) && $stable(
      o_m_axi_arqos
  ));

  // reads taken by the DMA and not yet issued
  // A read holds its slot in the sequencer only from its AR handshake on, so
  // while it waits in the DMA its slot must be held by something else. Its
  // beats are counted per slot from the request handshake to the issue
  // report, which follows AR by one cycle.
  localparam int unsigned SLOT_CODES = 1 << SLOT_W;

  int unsigned                  rd_queued_beats_r  [SLOT_CODES];
  int unsigned                  rd_queued_beats_nxt[SLOT_CODES];
  int unsigned                  ar_beats_r;
  logic        [SLOT_CODES-1:0] rd_queued;
  logic        [SLOT_CODES-1:0] rd_queued_r;
  logic        [SLOT_CODES-1:0] seq_slot_free;

  always_comb begin
    for (int s = 0; s < SLOT_CODES; s++) begin
      rd_queued_beats_nxt[s] = rd_queued_beats_r[s];
      for (int i = 0; i < NUM_RD; i++) begin
        if (rd_req_valid[i] && rd_req_ready[i] && (rd_req[i].slot == SLOT_W'(s))) begin
          rd_queued_beats_nxt[s] = rd_queued_beats_nxt[s] + 32'(rd_req[i].beats);
        end
      end
      if (rd_issue && (rd_issue_slot == SLOT_W'(s))) begin
        rd_queued_beats_nxt[s] = rd_queued_beats_nxt[s] - ar_beats_r;
      end
      rd_queued[s] = (rd_queued_beats_r[s] != 0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_beats_r  <= 0;
      rd_queued_r <= '0;
      for (int s = 0; s < SLOT_CODES; s++) begin
        rd_queued_beats_r[s] <= 0;
      end
    end else begin
      ar_beats_r  <= 32'(o_m_axi_arlen) + 1;
      rd_queued_r <= rd_queued;
      for (int s = 0; s < SLOT_CODES; s++) begin
        rd_queued_beats_r[s] <= rd_queued_beats_nxt[s];
      end
    end
  end

  assign seq_slot_free = SLOT_CODES'(u_seq.slot_free);

  a_rd_issue_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_issue |-> rd_queued_beats_r[rd_issue_slot] >= ar_beats_r);
  a_rd_queued_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_queued & seq_slot_free) == '0);
  a_alloc_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_alloc_valid |-> !rd_queued_r[slot_alloc]);

  // a read still waiting for the DMA to take it
  for (genvar i = 0; i < NUM_RD; i++) begin : g_rd_offered_assert
    a_rd_offered_not_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_req_valid[i] |-> !seq_slot_free[rd_req[i].slot]);
  end
`endif

endmodule
