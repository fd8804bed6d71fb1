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

    // frame of a waiting load, taken while no frame is held
    input  logic             i_start,
    input  logic [CTX_W-1:0] i_start_ctx,
    output logic             o_active,

    // oldest frame, the one being loaded
    input  logic              i_stop,
    output logic              o_held,
    output logic [ CTX_W-1:0] o_ctx,
    output logic [BAND_W-1:0] o_base,
    output logic [   DEC_W:0] o_lines_ready,

    // lines of the oldest frame below i_low_line are no longer needed
    input  logic                     i_low_valid,
    input  logic [        DEC_W-1:0] i_low_line,
    output logic [DEC_BAND_ROWS-1:0] o_line_failed,

    // read port by ring position, data one cycle after the request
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
  localparam int unsigned RING_POS_W = BAND_W + 1;  // ring position and a wrap bit
  localparam int unsigned MAX_REQ = 256;
  localparam int unsigned FRAMES = 2;

  typedef logic [RING_POS_W-1:0] ring_pos_t;

  // one frame of the band
  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [SLOT_W-1:0]     slot;
    logic [FRAME_W-1:0]    frame;
    logic                  block16;
    logic [DEC_W-1:0]      height;
    logic [DEC_BEAT_W-1:0] stride;
    logic [ADDR_W-1:0]     addr;
  } band_frame_t;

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

  // ===========================================================================
  // Frames held
  // ===========================================================================

  // Frames are held in block order in a ring of two. The head is the frame
  // being loaded, the next one is fetched as soon as the head leaves room.
  band_frame_t [FRAMES-1:0]             frame_r;
  logic        [FRAMES-1:0]             held_r;
  ring_pos_t   [FRAMES-1:0]             base_r;
  logic        [FRAMES-1:0][LINE_W-1:0] ready_r;
  logic                                 head_r;
  logic                                 push;
  logic                                 push_at;
  band_frame_t                          push_frame;

  assign push_at = head_r ^ held_r[head_r];

  // ===========================================================================
  // Frame opening
  // ===========================================================================

  // The context table is read one cycle before a frame is opened. Tags are
  // given round robin, so the frame after the newest one held is looked for
  // in the next context, and frames without reference 0 are passed over.
  typedef struct packed {
    logic                  valid;
    logic [FRAME_W-1:0]    frame;
    logic                  has_ref;
    logic [SLOT_W-1:0]     slot;
    logic                  block16;
    logic [DEC_W-1:0]      height;
    logic [DEC_BEAT_W-1:0] stride;
    logic [OFFSET_W-1:0]   offset;
    logic [PAGE_W-1:0]     slot_base;
  } entry_t;

  logic                 opening_r;
  logic                 demand;
  logic   [  CTX_W-1:0] look_ctx;
  entry_t               look_r;
  logic   [  CTX_W-1:0] look_ctx_r;
  logic                 look_demand_r;
  logic                 follow_valid_r;
  logic   [  CTX_W-1:0] follow_ctx_r;
  logic   [FRAME_W-1:0] follow_frame_r;
  logic                 follow_match;
  logic                 follow_push;
  logic                 follow_skip;
  logic                 demand_push;

  assign o_active = (|held_r) || opening_r || follow_push;
  assign demand   = i_start && !o_active;
  assign look_ctx = demand ? i_start_ctx : follow_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_ctx_r <= '0;
      look_r     <= '0;
    end else begin
      look_ctx_r <= look_ctx;
      look_r.valid <= i_ctx_table[look_ctx].valid;
      look_r.frame <= i_ctx_table[look_ctx].frame;
      look_r.has_ref <= i_ctx_table[look_ctx].ref_avail[0];
      look_r.slot <= i_ctx_table[look_ctx].ref_slot[0];
      look_r.block16 <= i_ctx_table[look_ctx].cfg.block16;
      look_r.height <= i_ctx_table[look_ctx].geom.dec_height;
      look_r.stride <= i_ctx_table[look_ctx].geom.dec_stride;
      look_r.offset <= i_ctx_table[look_ctx].geom.dec_offset;
      look_r.slot_base <= base_of(
          i_ctx_table[look_ctx].cfg.slot_base, i_ctx_table[look_ctx].ref_slot[0]
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_demand_r <= 1'b0;
      opening_r     <= 1'b0;
    end else begin
      look_demand_r <= demand;
      if (demand) begin
        opening_r <= 1'b1;
      end else if (look_demand_r) begin
        opening_r <= 1'b0;
      end
    end
  end

  assign follow_match = follow_valid_r && !opening_r && !look_demand_r && look_r.valid &&
                        (look_ctx_r == follow_ctx_r) && (look_r.frame == follow_frame_r);
  assign follow_push = follow_match && look_r.has_ref && !held_r[push_at];
  assign follow_skip = follow_match && !look_r.has_ref;
  assign demand_push = look_demand_r;
  assign push = demand_push || follow_push;

  always_comb begin
    push_frame.ctx     = look_ctx_r;
    push_frame.slot    = look_r.slot;
    push_frame.frame   = look_r.frame;
    push_frame.block16 = look_r.block16;
    push_frame.height  = look_r.height;
    push_frame.stride  = look_r.stride;
    push_frame.addr    = {look_r.slot_base + PAGE_W'(look_r.offset), PAGE_BITS'(0)};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      follow_valid_r <= 1'b0;
      follow_ctx_r   <= '0;
      follow_frame_r <= '0;
    end else if (push || follow_skip) begin
      follow_valid_r <= 1'b1;
      follow_ctx_r   <= look_ctx_r + 1'b1;
      follow_frame_r <= look_r.frame + 1'b1;
    end
  end

  // ===========================================================================
  // Fetch
  // ===========================================================================

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_SETUP,
    FETCH_RUN
  } fetch_state_e;

  fetch_state_e                  fetch_state_r;
  logic                          fetch_at_r;
  band_frame_t                   fetch_frame;
  logic         [    LINE_W-1:0] fetch_line_r;
  logic         [    ADDR_W-1:0] fetch_addr_r;
  ring_pos_t                     fetch_pos_r;
  ring_pos_t                     low_pos_r;
  logic                          room_r;
  logic                          more_r;
  logic                          last_r;
  logic                          committed_r;
  logic                          fetch_go;
  logic                          fetch_last;
  logic                          pipe_idle;
  logic                          plan_valid_r;
  logic         [    BAND_W-1:0] plan_index_r;
  logic         [     CTX_W-1:0] plan_ctx_r;
  logic         [    SLOT_W-1:0] plan_slot_r;
  logic         [   FRAME_W-1:0] plan_frame_r;
  logic         [DEC_BEAT_W-1:0] plan_stride_r;
  logic                          advance_r;
  logic                          req_valid_r;
  dma_rd_req_t                   req_r;
  logic         [      BY_W-1:0] dec_rows;
  logic         [    LINE_W-1:0] commit_lines;

  assign fetch_frame = frame_r[fetch_at_r];
  assign pipe_idle   = !plan_valid_r && !advance_r && !req_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_state_r <= FETCH_IDLE;
      fetch_at_r    <= 1'b0;
    end else begin
      case (fetch_state_r)
        FETCH_IDLE:  if (held_r[fetch_at_r] && pipe_idle) fetch_state_r <= FETCH_SETUP;
        FETCH_SETUP: fetch_state_r <= FETCH_RUN;
        default: begin
          if (fetch_go && fetch_last) begin
            fetch_state_r <= FETCH_IDLE;
            fetch_at_r    <= !fetch_at_r;
          end
        end
      endcase
    end
  end

  // A frame's first line follows the last line of the frame before it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_line_r <= '0;
      fetch_addr_r <= '0;
    end else if (fetch_state_r == FETCH_IDLE && held_r[fetch_at_r] && pipe_idle) begin
      fetch_line_r <= '0;
      fetch_addr_r <= fetch_frame.addr;
    end else begin
      if (fetch_go) begin
        fetch_line_r <= fetch_line_r + 1'b1;
      end
      if (advance_r) begin
        fetch_addr_r <= fetch_addr_r + ADDR_W'({req_r.beats, 5'b0_0000});
      end
    end
  end

  // Line yd is readable once its block row (4 yd / B) has been committed.
  assign dec_rows = dec_rows_of(i_slot_commit, fetch_frame.slot);
  assign commit_lines = fetch_frame.block16 ? LINE_W'({dec_rows, 2'b00}) :
                                              LINE_W'({dec_rows, 1'b0});

  // Every request is exactly one line. The DMA splits a request on its own,
  // so a burst of a multi-line request would start wherever ring room or the
  // commit counter cut the request before it, and the lines failed by one bad
  // beat would then depend on timing.
  //
  // The limits are registered. A request takes three cycles to issue, so
  // each is up to date before the next line is checked.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r      <= 1'b0;
      more_r      <= 1'b0;
      last_r      <= 1'b0;
      committed_r <= 1'b0;
    end else begin
      room_r      <= RING_POS_W'(fetch_pos_r - low_pos_r) < RING_POS_W'(DEC_BAND_ROWS);
      more_r      <= fetch_line_r < LINE_W'(fetch_frame.height);
      last_r      <= fetch_line_r + 1'b1 == LINE_W'(fetch_frame.height);
      committed_r <= fetch_line_r < commit_lines;
    end
  end

  assign fetch_go   = (fetch_state_r == FETCH_RUN) && pipe_idle && room_r && more_r && committed_r;
  assign fetch_last = last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_pos_r  <= '0;
      plan_valid_r <= 1'b0;
      advance_r    <= 1'b0;
      req_valid_r  <= 1'b0;
    end else begin
      if (fetch_go) begin
        fetch_pos_r <= fetch_pos_r + 1'b1;
      end
      plan_valid_r <= fetch_go;
      advance_r    <= plan_valid_r;
      if (plan_valid_r) begin
        req_valid_r <= 1'b1;
      end else if (i_rd_req_ready) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_go) begin
      plan_index_r  <= fetch_pos_r[BAND_W-1:0];
      plan_ctx_r    <= fetch_frame.ctx;
      plan_slot_r   <= fetch_frame.slot;
      plan_frame_r  <= fetch_frame.frame;
      plan_stride_r <= fetch_frame.stride;
    end
    if (plan_valid_r) begin
      req_r.addr  <= fetch_addr_r;
      req_r.beats <= REQ_BEATS_W'(plan_stride_r);
      req_r.ctx   <= plan_ctx_r;
      req_r.frame <= plan_frame_r;
      req_r.slot  <= plan_slot_r;
    end
  end

  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req       = req_r;

  // ===========================================================================
  // Beat receive
  // ===========================================================================

  logic                       rx_at_r;
  logic      [DEC_BEAT_W-1:0] rx_stride;
  logic      [     DEC_W-1:0] rx_height;
  logic      [    LINE_W-1:0] rx_line_r;
  ring_pos_t                  rx_pos_r;
  logic      [DEC_BEAT_W-1:0] rx_beat_r;
  logic                       line_err_r;
  logic                       line_end;
  logic                       line_failed;
  logic                       frame_end;
  logic      [    LINE_W-1:0] rx_lines;

  assign rx_stride   = frame_r[rx_at_r].stride;
  assign rx_height   = frame_r[rx_at_r].height;
  assign line_end    = (rx_beat_r == rx_stride - 1'b1);
  assign line_failed = line_err_r || i_rd_err;
  assign rx_lines    = rx_line_r + LINE_W'(line_end);
  assign frame_end   = line_end && (rx_lines == LINE_W'(rx_height));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_at_r    <= 1'b0;
      rx_line_r  <= '0;
      rx_pos_r   <= '0;
      rx_beat_r  <= '0;
      line_err_r <= 1'b0;
    end else if (i_rd_valid) begin
      rx_beat_r  <= line_end ? '0 : rx_beat_r + 1'b1;
      rx_pos_r   <= rx_pos_r + RING_POS_W'(line_end);
      line_err_r <= line_failed && !line_end;
      if (frame_end) begin
        rx_at_r   <= !rx_at_r;
        rx_line_r <= '0;
      end else begin
        rx_line_r <= rx_lines;
      end
    end
  end

  // ===========================================================================
  // Frame ring update
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r    <= '0;
      head_r    <= 1'b0;
      low_pos_r <= '0;
    end else begin
      if (push) begin
        held_r[push_at] <= 1'b1;
      end
      if (i_stop) begin
        held_r[head_r] <= 1'b0;
        head_r         <= !head_r;
        low_pos_r      <= base_r[head_r] + RING_POS_W'(frame_r[head_r].height);
      end else if (i_low_valid) begin
        low_pos_r <= base_r[head_r] + RING_POS_W'(i_low_line);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      frame_r[push_at] <= push_frame;
    end
    if (fetch_state_r == FETCH_IDLE && held_r[fetch_at_r] && pipe_idle) begin
      base_r[fetch_at_r] <= fetch_pos_r;
    end
  end

  // A line counts as ready with its last beat, which ends its last burst.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      if (push) begin
        ready_r[push_at] <= '0;
      end
      if (i_rd_valid && line_end) begin
        ready_r[rx_at_r] <= rx_lines;
      end
    end
  end

  assign o_held        = held_r[head_r];
  assign o_ctx         = frame_r[head_r].ctx;
  assign o_base        = base_r[head_r][BAND_W-1:0];
  assign o_lines_ready = held_r[head_r] ? ready_r[head_r] : '0;

  // ===========================================================================
  // Failed lines
  // ===========================================================================

  // The bursts of a line hold no beat of another line, so a failed beat
  // fails exactly its own line.
  logic [DEC_BAND_ROWS-1:0] failed_r;
  logic [DEC_BAND_ROWS-1:0] mark;
  logic [DEC_BAND_ROWS-1:0] clear;

  always_comb begin
    mark  = '0;
    clear = '0;
    for (int index = 0; index < DEC_BAND_ROWS; index++) begin
      if (i_rd_valid && line_end && line_failed && (rx_pos_r[BAND_W-1:0] == BAND_W'(index))) begin
        mark[index] = 1'b1;
      end
      if (plan_valid_r && (plan_index_r == BAND_W'(index))) begin
        clear[index] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
      .i_wr_addr({rx_pos_r[BAND_W-1:0], rx_beat_r[LINE_BEAT_W-1:0]}),
      .i_wr_data(i_rd_data),
      .i_rd_en  (i_rd_en),
      .i_rd_addr({i_rd_index, i_rd_beat}),
      .o_rd_data(o_rd_data)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [   RING_POS_W-1:0]            held_lines;
  logic [   RING_POS_W-1:0]            rx_lead;
  logic [DEC_BAND_ROWS-1:0][CTX_W-1:0] line_ctx_r;

  // context each ring line was fetched for
  always_ff @(posedge i_clk) begin
    for (int index = 0; index < DEC_BAND_ROWS; index++) begin
      if (clear[index]) begin
        line_ctx_r[index] <= plan_ctx_r;
      end
    end
  end

  assign held_lines = fetch_pos_r - low_pos_r;
  assign rx_lead    = fetch_pos_r - rx_pos_r;

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));
  a_req_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_go |-> fetch_line_r < commit_lines);
  a_req_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_go |-> fetch_line_r < LINE_W'(fetch_frame.height));
  a_req_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid |-> (o_rd_req.beats != '0) && (o_rd_req.beats <= REQ_BEATS_W'(MAX_REQ)));
  a_ring_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_lines <= RING_POS_W'(DEC_BAND_ROWS));
  a_beats_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> held_r[rx_at_r] && (rx_lead != '0) && (rx_lead <= RING_POS_W'(DEC_BAND_ROWS)));
  a_last_at_line_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_rd_last == line_end);
  a_stop_received :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop |-> held_r[head_r] && (ready_r[head_r] == LINE_W'(frame_r[head_r].height)));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !(|held_r));
  a_push_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !held_r[push_at]);
  a_read_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_en |-> held_r[head_r] && (line_ctx_r[i_rd_index] == frame_r[head_r].ctx));
  a_low_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_low_valid |-> held_r[head_r] && (i_low_line < frame_r[head_r].height));
  a_push_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[!head_r] |-> held_r[head_r]);
  a_low_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_low_valid && !i_stop |-> RING_POS_W'(base_r[head_r] + RING_POS_W'(i_low_line) - low_pos_r) <=
                               RING_POS_W'(DEC_BAND_ROWS));
`endif

endmodule
