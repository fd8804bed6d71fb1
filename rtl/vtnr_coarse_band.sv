// =============================================================================
// vtnr_coarse_band.sv : decimated band of the reference frame
// =============================================================================

module vtnr_coarse_band
  import vtnr_pkg::*;
#(
    localparam int unsigned LINE_BEATS  = MAX_WIDTH / (DEC_FACTOR * STRIP_PIXELS),
    localparam int unsigned LINE_BEAT_W = $clog2(LINE_BEATS),
    localparam int unsigned BAND_W      = $clog2(DEC_BAND_ROWS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t         [  NUM_CTX-1:0] i_ctx_table,
    input slot_commit_t [NUM_SLOTS-1:0] i_slot_commit,

    // band owner, one frame at a time
    input  logic             i_start,
    input  logic [CTX_W-1:0] i_start_ctx,
    input  logic             i_stop,
    output logic             o_active,
    output logic [CTX_W-1:0] o_ctx,

    // lines below i_low_line are no longer needed
    input logic [DEC_W-1:0] i_low_line,
    output logic [DEC_W:0] o_lines_ready,
    output logic [DEC_BAND_ROWS-1:0] o_line_failed,

    // read port, data one cycle after the request
    input  logic                   i_rd_en,
    input  logic [     BAND_W-1:0] i_rd_index,
    input  logic [LINE_BEAT_W-1:0] i_rd_beat,
    output logic [     WORD_W-1:0] o_rd_data,

    // DMA read requester
    output logic                     o_rd_req_valid,
    input  logic                     i_rd_req_ready,
    output dma_rd_req_t              o_rd_req,
    input  logic                     i_rd_valid,
    input  logic        [WORD_W-1:0] i_rd_data,
    input  logic                     i_rd_last,
    input  logic                     i_rd_err
);

  localparam int unsigned DEPTH = DEC_BAND_ROWS * LINE_BEATS;
  localparam int unsigned LINE_W = DEC_W + 1;
  localparam int unsigned COUNT_W = BAND_W + 1;
  localparam int unsigned MAX_REQ = 256;
  localparam int unsigned PAGE_BEAT_W = PAGE_BITS - $clog2(BEAT_BYTES);
  localparam int unsigned BURST_W = $clog2(MAX_BURST_BEATS);

  typedef enum logic [1:0] {
    BAND_IDLE,
    BAND_SETUP,
    BAND_RUN
  } band_state_e;

  band_state_e                  state_r;
  logic        [     CTX_W-1:0] ctx_r;
  logic        [    SLOT_W-1:0] slot_r;
  logic        [   FRAME_W-1:0] frame_r;
  logic                         block16_r;
  logic        [     DEC_W-1:0] height_r;
  logic        [DEC_BEAT_W-1:0] stride_r;
  logic        [    ADDR_W-1:0] addr_r;
  logic        [   COUNT_W-1:0] stride_lines_r;

  // ===========================================================================
  // Frame setup
  // ===========================================================================

  // Lines per request are capped so that a request stays within 256 beats.
  function automatic logic [COUNT_W-1:0] lines_per_request(input logic [DEC_BEAT_W-1:0] stride);
    logic [COUNT_W-1:0] lines;
    lines = COUNT_W'(1);
    for (int count = 2; count <= DEC_BAND_ROWS; count++) begin
      if (32'(count) * 32'(stride) <= MAX_REQ) begin
        lines = COUNT_W'(count);
      end
    end
    return lines;
  endfunction

  // Slot numbers past NUM_SLOTS select nothing, so no read passes the end.
  function automatic logic [PAGE_W-1:0] base_of(input logic [NUM_SLOTS-1:0][PAGE_W-1:0] bases,
                                                input logic [SLOT_W-1:0] slot);
    logic [PAGE_W-1:0] base;
    base = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot == SLOT_W'(s)) base = bases[s];
    end
    return base;
  endfunction

  function automatic logic [BY_W-1:0] dec_rows_of(input slot_commit_t [NUM_SLOTS-1:0] commits,
                                                  input logic [SLOT_W-1:0] slot);
    logic [BY_W-1:0] rows;
    rows = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot == SLOT_W'(s)) rows = commits[s].dec_rows;
    end
    return rows;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BAND_IDLE;
    end else begin
      case (state_r)
        BAND_IDLE:  if (i_start) state_r <= BAND_SETUP;
        BAND_SETUP: state_r <= BAND_RUN;
        default:    if (i_stop) state_r <= BAND_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    logic [PAGE_W-1:0] base;
    if (state_r == BAND_IDLE && i_start) begin
      base = base_of(i_ctx_table[i_start_ctx].cfg.slot_base, i_ctx_table[i_start_ctx].ref_slot[0]);
      ctx_r     <= i_start_ctx;
      slot_r    <= i_ctx_table[i_start_ctx].ref_slot[0];
      frame_r   <= i_ctx_table[i_start_ctx].frame;
      block16_r <= i_ctx_table[i_start_ctx].cfg.block16;
      height_r  <= i_ctx_table[i_start_ctx].geom.dec_height;
      stride_r  <= i_ctx_table[i_start_ctx].geom.dec_stride;
      addr_r    <= {base + PAGE_W'(i_ctx_table[i_start_ctx].geom.dec_offset), PAGE_BITS'(0)};
    end
    if (state_r == BAND_SETUP) begin
      stride_lines_r <= lines_per_request(stride_r);
    end
  end

  assign o_active = (state_r != BAND_IDLE);
  assign o_ctx    = ctx_r;

  // ===========================================================================
  // Request sizing
  // ===========================================================================

  logic        [ LINE_W-1:0] fetch_line_r;
  logic        [ ADDR_W-1:0] fetch_addr_r;
  logic        [ LINE_W-1:0] commit_lines;
  logic        [ LINE_W-1:0] room_end;
  logic        [ LINE_W-1:0] fetch_end;
  logic        [ LINE_W-1:0] fetch_count;
  logic                      fetch_go;
  logic                      req_valid_r;
  dma_rd_req_t               req_r;
  logic        [ LINE_W-1:0] req_end_r;
  logic        [ BAND_W-1:0] clear_first_r;
  logic        [COUNT_W-1:0] clear_count_r;
  logic                      clear_r;
  logic        [   BY_W-1:0] dec_rows;

  // Line yd is readable once its block row (4 yd / B) has been committed.
  assign dec_rows = dec_rows_of(i_slot_commit, slot_r);
  assign commit_lines = block16_r ? LINE_W'({dec_rows, 2'b00}) : LINE_W'({dec_rows, 1'b0});
  assign room_end = LINE_W'(i_low_line) + LINE_W'(DEC_BAND_ROWS);

  always_comb begin
    fetch_end = LINE_W'(height_r);
    if (room_end < fetch_end) fetch_end = room_end;
    if (commit_lines < fetch_end) fetch_end = commit_lines;
    if (fetch_line_r + LINE_W'(stride_lines_r) < fetch_end) begin
      fetch_end = fetch_line_r + LINE_W'(stride_lines_r);
    end
    fetch_count = (fetch_end > fetch_line_r) ? fetch_end - fetch_line_r : '0;
  end

  assign fetch_go = (state_r == BAND_RUN) && !req_valid_r && (fetch_count != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      clear_r     <= 1'b0;
    end else begin
      clear_r <= fetch_go;
      if (fetch_go) begin
        req_valid_r <= 1'b1;
      end else if (i_rd_req_ready) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == BAND_SETUP) begin
      fetch_line_r <= '0;
    end else if (fetch_go) begin
      fetch_line_r <= fetch_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == BAND_SETUP) begin
      fetch_addr_r <= addr_r;
    end else if (clear_r) begin
      fetch_addr_r <= fetch_addr_r + ADDR_W'({req_r.beats, 5'b0_0000});
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_go) begin
      req_r.addr    <= fetch_addr_r;
      req_r.beats   <= REQ_BEATS_W'(32'(fetch_count) * 32'(stride_r));
      req_r.ctx     <= ctx_r;
      req_r.frame   <= frame_r;
      req_r.slot    <= slot_r;
      req_end_r     <= fetch_end;
      clear_first_r <= fetch_line_r[BAND_W-1:0];
      clear_count_r <= COUNT_W'(fetch_count);
    end
  end

  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req       = req_r;

  // ===========================================================================
  // Beat receive
  // ===========================================================================

  logic [     LINE_W-1:0] rx_line_r;
  logic [ DEC_BEAT_W-1:0] rx_beat_r;
  logic [PAGE_BEAT_W-1:0] rx_page_beat_r;
  logic [    BURST_W-1:0] burst_beat_r;
  logic [     LINE_W-1:0] burst_line_r;
  logic                   burst_err_r;
  logic                   line_end;
  logic                   burst_end;
  logic                   burst_failed;
  logic [     LINE_W-1:0] lines_ready_r;

  assign line_end = (rx_beat_r == stride_r - 1'b1);
  assign burst_end = i_rd_last || (&burst_beat_r) || (&rx_page_beat_r);
  assign burst_failed = burst_err_r || i_rd_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == BAND_SETUP) begin
      rx_line_r      <= '0;
      rx_beat_r      <= '0;
      rx_page_beat_r <= '0;
      burst_beat_r   <= '0;
      burst_line_r   <= '0;
      burst_err_r    <= 1'b0;
      lines_ready_r  <= '0;
    end else if (i_rd_valid) begin
      rx_beat_r      <= line_end ? '0 : rx_beat_r + 1'b1;
      rx_line_r      <= rx_line_r + LINE_W'(line_end);
      rx_page_beat_r <= rx_page_beat_r + 1'b1;
      if (burst_end) begin
        burst_beat_r  <= '0;
        burst_err_r   <= 1'b0;
        burst_line_r  <= rx_line_r + LINE_W'(line_end);
        lines_ready_r <= rx_line_r + LINE_W'(line_end);
      end else begin
        burst_beat_r <= burst_beat_r + 1'b1;
        burst_err_r  <= burst_failed;
      end
    end
  end

  assign o_lines_ready = (state_r == BAND_RUN) ? lines_ready_r : '0;

  // ===========================================================================
  // Failed lines
  // ===========================================================================

  // A failed burst fails every line it touches, which with short lines can be
  // up to MAX_BURST_BEATS lines at once.
  logic [DEC_BAND_ROWS-1:0] failed_r;
  logic [DEC_BAND_ROWS-1:0] mark;
  logic [DEC_BAND_ROWS-1:0] clear;
  logic [       LINE_W-1:0] burst_span;

  assign burst_span = rx_line_r - burst_line_r;

  always_comb begin
    logic [BAND_W-1:0] offset;
    mark  = '0;
    clear = '0;
    for (int index = 0; index < DEC_BAND_ROWS; index++) begin
      offset = BAND_W'(index) - burst_line_r[BAND_W-1:0];
      if (i_rd_valid && burst_end && burst_failed && (LINE_W'(offset) <= burst_span)) begin
        mark[index] = 1'b1;
      end
      offset = BAND_W'(index) - clear_first_r;
      if (clear_r && (COUNT_W'(offset) < clear_count_r)) begin
        clear[index] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_r <= '0;
    end else if (state_r == BAND_SETUP) begin
      failed_r <= '0;
    end else begin
      failed_r <= (failed_r & ~clear) | mark;
    end
  end

  assign o_line_failed = failed_r;

  // ===========================================================================
  // Storage
  // ===========================================================================

  vtnr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_rd_valid),
      .i_wr_addr({rx_line_r[BAND_W-1:0], rx_beat_r[LINE_BEAT_W-1:0]}),
      .i_wr_data(i_rd_data),
      .i_rd_en  (i_rd_en),
      .i_rd_addr({i_rd_index, i_rd_beat}),
      .o_rd_data(o_rd_data)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));
  a_req_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid |-> req_end_r <= commit_lines);
  a_req_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid |-> req_end_r <= room_end);
  a_req_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid |-> (o_rd_req.beats != '0) && (o_rd_req.beats <= REQ_BEATS_W'(MAX_REQ)));
  a_beats_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> (state_r == BAND_RUN) && (rx_line_r < fetch_line_r));
  a_last_at_request_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid && i_rd_last |-> line_end);
  a_stop_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop |-> (state_r == BAND_RUN) && !req_valid_r && (rx_line_r == fetch_line_r));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == BAND_IDLE);
  a_low_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == BAND_RUN && $past(
      state_r == BAND_RUN
  ) |-> i_low_line >= $past(
      i_low_line
  ));
`endif

endmodule
