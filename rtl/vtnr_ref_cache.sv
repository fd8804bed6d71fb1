// =============================================================================
// vtnr_ref_cache.sv : tile cache of one reference frame
// =============================================================================

module vtnr_ref_cache
  import vtnr_pkg::*;
  import vtnr_cache_pkg::*;
#(
    parameter int unsigned REF     = 0,
    parameter int unsigned TILES   = CACHE_TILES,
    parameter int unsigned HANDLES = NUM_HANDLES
) (
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t         [  NUM_CTX-1:0] i_ctx_table,
    input slot_commit_t [NUM_SLOTS-1:0] i_slot_commit,

    input logic              i_slot_alloc_valid,
    input logic [SLOT_W-1:0] i_slot_alloc,

    // window posts
    input  logic        i_post_valid,
    output logic        o_post_ready,
    input  cache_post_t i_post,
    output handle_t     o_post_handle,

    // reads, estimator on 0 and warp on 1
    input  logic       [1:0] i_req_valid,
    output logic       [1:0] o_req_ready,
    input  cache_req_t [1:0] i_req,
    output logic       [1:0] o_rsp_valid,
    output cache_rsp_t [1:0] o_rsp,

    // handle releases, oldest first
    input  logic    i_release_valid,
    output logic    o_release_ready,
    input  handle_t i_release_handle,

    // DMA read requester
    output logic                     o_rd_req_valid,
    input  logic                     i_rd_req_ready,
    output dma_rd_req_t              o_rd_req,
    input  logic                     i_rd_valid,
    input  logic        [WORD_W-1:0] i_rd_data,
    input  logic                     i_rd_last,
    input  logic                     i_rd_err
);

  localparam int unsigned PORTS = 2;
  localparam int unsigned BANKS = CACHE_BANKS;
  localparam int unsigned BANK_SLOTS = TILES / BANKS;
  localparam int unsigned INDEX_W = $clog2(BANK_SLOTS);
  localparam int unsigned HANDLE_IDX_W = $clog2(HANDLES);
  localparam int unsigned RAM_DEPTH = BANK_SLOTS * TILE_LINES;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  // ===========================================================================
  // Post intake
  // ===========================================================================

  logic                       table_full;
  logic    [HANDLE_IDX_W-1:0] next_handle;
  logic                       take;
  logic                       walk_valid;
  logic                       walk_ready;
  logic    [       CTX_W-1:0] walk_ctx;
  logic    [      SLOT_W-1:0] walk_slot;
  window_t                    walk_window;

  vtnr_cache_post #(
      .REF(REF)
  ) u_post (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx_table  (i_ctx_table),
      .i_post_valid (i_post_valid),
      .o_post_ready (o_post_ready),
      .i_post       (i_post),
      .i_table_full (table_full),
      .o_take       (take),
      .o_walk_valid (walk_valid),
      .i_walk_ready (walk_ready),
      .o_walk_ctx   (walk_ctx),
      .o_walk_slot  (walk_slot),
      .o_walk_window(walk_window)
  );

  assign o_post_handle = handle_t'(next_handle);

  // ===========================================================================
  // Slots and window table
  // ===========================================================================

  logic                                                                     fill_valid;
  logic                                                                     fill_ready;
  logic        [  CTX_W-1:0]                                                fill_ctx;
  tile_tag_t                                                                fill_tag;
  logic                                                                     fill_bank;
  logic        [INDEX_W-1:0]                                                fill_index;
  logic                                                                     beat_valid;
  logic                                                                     beat_bank;
  logic        [INDEX_W-1:0]                                                beat_index;
  logic        [ LINE_W-1:0]                                                beat_line;
  logic                                                                     done_valid;
  logic                                                                     done_poison;
  logic        [  PORTS-1:0][HANDLE_IDX_W-1:0]                              look_handle;
  logic        [  PORTS-1:0]                                                look_walked;
  window_t     [  PORTS-1:0]                                                look_window;
  logic        [  PORTS-1:0][    WIN_ROWS-1:0][WIN_STRIPS-1:0][INDEX_W-1:0] look_index;
  logic        [  PORTS-1:0][       BANKS-1:0][   INDEX_W-1:0]              read_index;
  tile_state_e [  PORTS-1:0][       BANKS-1:0]                              tile_state;
  logic        [  PORTS-1:0][       BANKS-1:0]                              tile_poison;

  vtnr_cache_slots #(
      .TILES  (TILES),
      .HANDLES(HANDLES),
      .PORTS  (PORTS)
  ) u_slots (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_table_full      (table_full),
      .o_next_handle     (next_handle),
      .i_take            (take),
      .i_walk_valid      (walk_valid),
      .o_walk_ready      (walk_ready),
      .i_walk_ctx        (walk_ctx),
      .i_walk_slot       (walk_slot),
      .i_walk_window     (walk_window),
      .o_fill_valid      (fill_valid),
      .i_fill_ready      (fill_ready),
      .o_fill_ctx        (fill_ctx),
      .o_fill_tag        (fill_tag),
      .o_fill_bank       (fill_bank),
      .o_fill_index      (fill_index),
      .i_beat_valid      (beat_valid),
      .i_beat_bank       (beat_bank),
      .i_beat_index      (beat_index),
      .i_done_valid      (done_valid),
      .i_done_poison     (done_poison),
      .i_release_valid   (i_release_valid),
      .o_release_ready   (o_release_ready),
      .i_release_handle  (HANDLE_IDX_W'(i_release_handle)),
      .i_slot_alloc_valid(i_slot_alloc_valid),
      .i_slot_alloc      (i_slot_alloc),
      .i_look_handle     (look_handle),
      .o_look_walked     (look_walked),
      .o_look_window     (look_window),
      .o_look_index      (look_index),
      .i_tile_index      (read_index),
      .o_tile_state      (tile_state),
      .o_tile_poison     (tile_poison)
  );

  // ===========================================================================
  // Refills
  // ===========================================================================

  vtnr_cache_fill #(
      .TILES(TILES)
  ) u_fill (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx_table   (i_ctx_table),
      .i_slot_commit (i_slot_commit),
      .i_push_valid  (fill_valid),
      .o_push_ready  (fill_ready),
      .i_push_ctx    (fill_ctx),
      .i_push_tag    (fill_tag),
      .i_push_bank   (fill_bank),
      .i_push_index  (fill_index),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req      (o_rd_req),
      .i_rd_valid    (i_rd_valid),
      .i_rd_last     (i_rd_last),
      .i_rd_err      (i_rd_err),
      .o_beat_valid  (beat_valid),
      .o_beat_bank   (beat_bank),
      .o_beat_index  (beat_index),
      .o_beat_line   (beat_line),
      .o_done_valid  (done_valid),
      .o_done_poison (done_poison)
  );

  // ===========================================================================
  // Read ports
  // ===========================================================================

  logic [PORTS-1:0]             read_valid;
  logic [PORTS-1:0][ BANKS-1:0] read_need;
  logic [PORTS-1:0][LINE_W-1:0] read_line;
  logic [PORTS-1:0]             grant;
  logic [BANKS-1:0][WORD_W-1:0] bank_rdata;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    vtnr_cache_port #(
        .REF    (REF),
        .TILES  (TILES),
        .HANDLES(HANDLES)
    ) u_port (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_ctx_table  (i_ctx_table),
        .i_slot_commit(i_slot_commit),
        .i_req_valid  (i_req_valid[p]),
        .o_req_ready  (o_req_ready[p]),
        .i_req        (i_req[p]),
        .o_look_handle(look_handle[p]),
        .i_look_walked(look_walked[p]),
        .i_look_window(look_window[p]),
        .i_look_index (look_index[p]),
        .o_read_valid (read_valid[p]),
        .o_read_need  (read_need[p]),
        .o_read_index (read_index[p]),
        .o_read_line  (read_line[p]),
        .i_tile_state (tile_state[p]),
        .i_tile_poison(tile_poison[p]),
        .i_grant      (grant[p]),
        .i_bank_rdata (bank_rdata),
        .o_rsp_valid  (o_rsp_valid[p]),
        .o_rsp        (o_rsp[p])
    );
  end

  // ===========================================================================
  // Bank arbitration
  // ===========================================================================

  // Refill beats always win their bank. Two reads that share a bank take
  // turns, and reads of different banks go together.
  logic [PORTS-1:0] want;
  logic             conflict;
  logic             favour_r;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      want[p] = read_valid[p] && !(beat_valid && read_need[p][beat_bank]);
    end
    conflict = want[0] && want[1] && ((read_need[0] & read_need[1]) != '0);
    grant[0] = want[0] && !(conflict && favour_r);
    grant[1] = want[1] && !(conflict && !favour_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      favour_r <= 1'b0;
    end else if (conflict) begin
      favour_r <= grant[0];
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [BANKS-1:0] bank_write;
  logic [BANKS-1:0][PORTS-1:0] bank_read;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [RAM_ADDR_W-1:0] bank_addr;

    assign bank_write[b]   = beat_valid && (beat_bank == 1'(b));
    assign bank_read[b][0] = grant[0] && read_need[0][b];
    assign bank_read[b][1] = grant[1] && read_need[1][b];

    always_comb begin
      if (bank_write[b]) begin
        bank_addr = {beat_index, beat_line};
      end else if (bank_read[b][0]) begin
        bank_addr = {read_index[0][b], read_line[0]};
      end else begin
        bank_addr = {read_index[1][b], read_line[1]};
      end
    end

    vtnr_ram_sp #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(WORD_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_write[b] || (bank_read[b] != '0)),
        .i_we   (bank_write[b]),
        .i_addr (bank_addr),
        .i_wdata(i_rd_data),
        .o_rdata(bank_rdata[b])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_release_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid |-> 32'(i_release_handle) < HANDLES);
  a_release_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid && !o_release_ready |=> i_release_valid && $stable(
      i_release_handle
  ));
  for (genvar b = 0; b < BANKS; b++) begin : g_check
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {bank_write[b], bank_read[b]}
    ));
  end
`endif

endmodule
