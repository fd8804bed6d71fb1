// =============================================================================
// vtnr_warp.sv : bilinear quarter-pixel warp of four references
// =============================================================================

module vtnr_warp
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the size, block size and reference fields of a context are used.
    input  ctx_t  [NUM_CTX-1:0] i_ctx_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                i_desc_valid,
    output logic                o_desc_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Block statistics and the SADs of older references are not used here.
    input  desc_t               i_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    // tile cache, one port per reference
    output logic       [NUM_REFS-1:0] o_cache_req_valid,
    input  logic       [NUM_REFS-1:0] i_cache_req_ready,
    output cache_req_t [NUM_REFS-1:0] o_cache_req,
    input  logic       [NUM_REFS-1:0] i_cache_rsp_valid,
    input  cache_rsp_t [NUM_REFS-1:0] i_cache_rsp,

    // window releases, in block order per reference
    output logic    [NUM_REFS-1:0] o_release_valid,
    input  logic    [NUM_REFS-1:0] i_release_ready,
    output handle_t [NUM_REFS-1:0] o_release_handle,

    // current pixels
    output logic                 o_lb_req_valid,
    input  logic                 i_lb_req_ready,
    output lb_req_t              o_lb_req,
    input  logic                 i_lb_rsp_valid,
    input  logic    [WORD_W-1:0] i_lb_rsp_data,

    // candidates, two pixels a beat
    output logic      o_beat_valid,
    input  logic      i_beat_ready,
    output pix_beat_t o_beat,

    // per-block outcome, in block order
    output logic       o_rec_valid,
    input  logic       i_rec_ready,
    output block_rec_t o_rec
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned DESC_DEPTH = 8;
  localparam int unsigned WIN_W = SEG_PIXELS * PIXEL_W + SEG_PIXELS + 1;
  localparam int unsigned EVEN_LINES = MAX_BLOCK / 2 + 1;  // lines 0, 2, .. 16
  localparam int unsigned ODD_LINES = MAX_BLOCK / 2;  // lines 1, 3, .. 15
  localparam int unsigned RELEASE_DEPTH = 2;
  localparam int unsigned EVEN_DEPTH = 2 * EVEN_LINES;
  localparam int unsigned ODD_DEPTH = 2 * ODD_LINES;
  localparam int unsigned CUR_DEPTH = 2 * MAX_BLOCK;
  localparam int unsigned EVEN_ADDR_W = $clog2(EVEN_DEPTH);
  localparam int unsigned ODD_ADDR_W = $clog2(ODD_DEPTH);
  localparam int unsigned CUR_ADDR_W = $clog2(CUR_DEPTH);

  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [ROWSEQ_W-1:0]    rowseq;
    logic [LB_LINE_W-1:0]   lb_line;
    logic [BX_W-1:0]        bx;
    logic [BY_W-1:0]        by;
    logic                   row_last;
    logic                   frame_last;
    vec_t [NUM_REFS-1:0]    vec;
    logic [NUM_REFS-1:0]    keep;
    logic [NUM_REFS-1:0]    failed;      // failed search reads, from the estimators
    logic                   sad_valid;   // SAD_0 computed
    logic [SAD_W-1:0]       sad;         // SAD_0
    logic [NUM_REFS-1:0]    posted;
    handle_t [NUM_REFS-1:0] handle;
  } block_t;

  typedef enum logic [1:0] {
    HALF_FREE    = 2'd0,
    HALF_LOADING = 2'd1,
    HALF_READY   = 2'd2,
    HALF_OUTPUT  = 2'd3
  } half_e;

  function automatic logic [EVEN_ADDR_W-1:0] even_address(input logic half,
                                                          input logic [3:0] entry);
    return half ? EVEN_ADDR_W'(EVEN_LINES) + EVEN_ADDR_W'(entry) : EVEN_ADDR_W'(entry);
  endfunction

  function automatic logic [ODD_ADDR_W-1:0] odd_address(input logic half, input logic [2:0] entry);
    return {half, entry};
  endfunction

  // lines j and j+1 are entry j/2 of the odd store and entry j/2 of the even
  // store, except that an odd j takes the next even entry
  function automatic logic [EVEN_ADDR_W-1:0] read_even_of(input logic half, input logic [3:0] line);
    return even_address(half, 4'(line[3:1]) + 4'(line[0]));
  endfunction

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================

  block_t desc_in;
  block_t head;
  logic head_valid;
  logic head_pop;

  /* verilator lint_off UNUSEDSIGNAL */
  // flow control uses the ready output
  logic [$clog2(DESC_DEPTH+1)-1:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign desc_in.ctx        = i_desc.ctx;
  assign desc_in.rowseq     = i_desc.rowseq;
  assign desc_in.lb_line    = i_desc.lb_line;
  assign desc_in.bx         = i_desc.bx;
  assign desc_in.by         = i_desc.by;
  assign desc_in.row_last   = i_desc.row_last;
  assign desc_in.frame_last = i_desc.frame_last;
  assign desc_in.vec        = i_desc.vec;
  assign desc_in.keep       = i_desc.keep;
  assign desc_in.failed     = i_desc.failed;
  assign desc_in.sad_valid  = i_desc.sad_valid[0];
  assign desc_in.sad        = i_desc.sad[0];
  assign desc_in.posted     = i_desc.posted;
  assign desc_in.handle     = i_desc.handle;

  vtnr_fifo #(
      .WIDTH($bits(block_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_desc_valid),
      .o_ready(o_desc_ready),
      .i_data (desc_in),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(desc_count)
  );

  // ===========================================================================
  // Block loads
  // ===========================================================================

  half_e  [         1:0]               half_state_r;
  half_e  [         1:0]               half_state_nxt;
  block_t [         1:0]               half_block_r;
  logic   [         1:0]               half_block16_r;
  logic   [         1:0][NUM_REFS-1:0] half_use_r;
  logic                                load_half_r;
  logic   [ NUM_CTX-1:0][NUM_REFS-1:0] sticky_r;
  logic                                load_start;
  logic                                load_busy;
  logic                                load_done;
  logic   [NUM_REFS-1:0]               load_poison;
  logic   [NUM_REFS-1:0]               load_mask;
  logic                                head_first;
  logic                                load_first_r;
  logic   [NUM_REFS-1:0]               loaded_r;
  logic   [NUM_REFS-1:0]               poisoned;
  logic                                rec_valid_r;
  logic   [NUM_REFS-1:0]               release_room;

  assign head_first = (head.bx == '0) && (head.by == '0);
  assign load_start = head_valid && !load_busy && (half_state_r[load_half_r] == HALF_FREE) &&
                      (!rec_valid_r || i_rec_ready) && (release_room == '1);
  assign head_pop = load_start;

  // A reference already excluded for the frame, or by the block's own search
  // reads, is not read again. Only a posted window can be read.
  always_comb begin
    for (int k = 0; k < NUM_REFS; k++) begin
      load_mask[k] = i_ctx_table[head.ctx].ref_avail[k] && head.posted[k] && !head.failed[k] &&
                     (head_first || !sticky_r[head.ctx][k]);
    end
  end

  // exclusion carried from block to block of a frame
  always_comb begin
    for (int k = 0; k < NUM_REFS; k++) begin
      poisoned[k] = (!load_first_r && sticky_r[half_block_r[load_half_r].ctx][k]) ||
                    (loaded_r[k] && load_poison[k]) ||
                    (i_ctx_table[half_block_r[load_half_r].ctx].ref_avail[k] &&
                     half_block_r[load_half_r].failed[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_half_r  <= 1'b0;
      sticky_r     <= '0;
      load_first_r <= 1'b0;
      loaded_r     <= '0;
    end else begin
      if (load_start) begin
        load_first_r <= head_first;
        loaded_r     <= load_mask;
      end
      if (load_done) begin
        load_half_r <= !load_half_r;
        sticky_r[half_block_r[load_half_r].ctx] <= poisoned;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_start) begin
      half_block_r[load_half_r]   <= head;
      half_block16_r[load_half_r] <= i_ctx_table[head.ctx].cfg.block16;
    end
    if (load_done) begin
      half_use_r[load_half_r] <= half_block_r[load_half_r].keep & loaded_r & ~poisoned;
    end
  end

  logic [NUM_REFS-1:0]            win_we;
  logic [NUM_REFS-1:0][      4:0] win_line;
  logic [NUM_REFS-1:0][WIN_W-1:0] win_wdata;
  logic                           cur_we;
  logic [         3:0]            cur_line;
  logic [  WORD_W-1:0]            cur_wdata;

  vtnr_warp_load u_load (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx_table      (i_ctx_table),
      .i_start          (load_start),
      .i_ctx            (head.ctx),
      .i_bx             (head.bx),
      .i_by             (head.by),
      .i_lb_line        (head.lb_line),
      .i_vec            (head.vec),
      .i_load           (load_mask),
      .i_handle         (head.handle),
      .o_busy           (load_busy),
      .o_done           (load_done),
      .o_poison         (load_poison),
      .o_cache_req_valid(o_cache_req_valid),
      .i_cache_req_ready(i_cache_req_ready),
      .o_cache_req      (o_cache_req),
      .i_cache_rsp_valid(i_cache_rsp_valid),
      .i_cache_rsp      (i_cache_rsp),
      .o_lb_req_valid   (o_lb_req_valid),
      .i_lb_req_ready   (i_lb_req_ready),
      .o_lb_req         (o_lb_req),
      .i_lb_rsp_valid   (i_lb_rsp_valid),
      .i_lb_rsp_data    (i_lb_rsp_data),
      .o_win_we         (win_we),
      .o_win_line       (win_line),
      .o_win_wdata      (win_wdata),
      .o_cur_we         (cur_we),
      .o_cur_line       (cur_line),
      .o_cur_wdata      (cur_wdata)
  );

  // ===========================================================================
  // Block records
  // ===========================================================================

  // A load starts only when the record register will be free at its end, so
  // a finished load never waits for its record to be taken.
  block_rec_t rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
    end else if (load_done) begin
      rec_valid_r <= 1'b1;
    end else if (i_rec_ready) begin
      rec_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_done) begin
      rec_r.ctx        <= half_block_r[load_half_r].ctx;
      rec_r.bx         <= half_block_r[load_half_r].bx;
      rec_r.by         <= half_block_r[load_half_r].by;
      rec_r.frame_last <= half_block_r[load_half_r].frame_last;
      rec_r.failed     <= poisoned;
      rec_r.keep       <= half_block_r[load_half_r].keep;
      rec_r.sad_valid  <= half_block_r[load_half_r].sad_valid;
      rec_r.sad        <= half_block_r[load_half_r].sad;
      rec_r.vec        <= half_block_r[load_half_r].vec[0];
    end
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec       = rec_r;

  // ===========================================================================
  // Window releases
  // ===========================================================================

  // A load starts only when every release queue has room, so the end of a
  // load never waits for the cache to take a release.
  logic [NUM_REFS-1:0] release_push;

  for (genvar k = 0; k < NUM_REFS; k++) begin : g_release
    /* verilator lint_off UNUSEDSIGNAL */
    // flow control uses the ready output
    logic [$clog2(RELEASE_DEPTH+1)-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign release_push[k] = load_done && half_block_r[load_half_r].posted[k];

    vtnr_fifo #(
        .WIDTH(HANDLE_W),
        .DEPTH(RELEASE_DEPTH)
    ) u_release_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(release_push[k]),
        .o_ready(release_room[k]),
        .i_data (half_block_r[load_half_r].handle[k]),
        .o_valid(o_release_valid[k]),
        .i_ready(i_release_ready[k]),
        .o_data (o_release_handle[k]),
        .o_count(count)
    );
  end

  // ===========================================================================
  // Output sequence
  // ===========================================================================

  // The sequence is decided one cycle ahead, so every store read takes its
  // enable and address straight from flops. A beat is read only when the
  // output queue will have room for it, so the beat pipeline never stalls
  // and the downstream ready reaches no macro pin.
  logic       emit_r;
  logic       emit_nxt;
  logic       out_half_r;
  logic       out_half_nxt;
  logic       seq_active_r;
  logic       seq_active_nxt;
  logic [3:0] seq_line_r;
  logic [3:0] seq_line_nxt;
  logic [2:0] seq_pair_r;
  logic [2:0] seq_pair_nxt;
  logic       seq_block16;
  logic       seq_line_end;
  logic       seq_block_end;
  logic       seq_chain;
  logic       seq_begin;
  logic       beat_room;

  assign seq_block16   = half_block16_r[out_half_r];
  assign seq_line_end  = seq_pair_r == (seq_block16 ? 3'd7 : 3'd3);
  assign seq_block_end = seq_line_end && (seq_line_r == (seq_block16 ? 4'd15 : 4'd7));
  assign seq_chain     = emit_r && seq_block_end && (half_state_r[!out_half_r] == HALF_READY);
  assign seq_begin     = !seq_active_r && (half_state_r[out_half_r] == HALF_READY);

  always_comb begin
    out_half_nxt   = out_half_r;
    seq_active_nxt = seq_active_r;
    seq_line_nxt   = seq_line_r;
    seq_pair_nxt   = seq_pair_r;
    if (seq_begin) begin
      seq_active_nxt = 1'b1;
      seq_line_nxt   = '0;
      seq_pair_nxt   = '0;
    end else if (emit_r) begin
      if (seq_block_end) begin
        out_half_nxt   = !out_half_r;
        seq_active_nxt = seq_chain;
        seq_line_nxt   = '0;
        seq_pair_nxt   = '0;
      end else if (seq_line_end) begin
        seq_line_nxt = seq_line_r + 1'b1;
        seq_pair_nxt = '0;
      end else begin
        seq_pair_nxt = seq_pair_r + 1'b1;
      end
    end
  end

  assign emit_nxt = seq_active_nxt && beat_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_r       <= 1'b0;
      out_half_r   <= 1'b0;
      seq_active_r <= 1'b0;
      seq_line_r   <= '0;
      seq_pair_r   <= '0;
    end else begin
      emit_r       <= emit_nxt;
      out_half_r   <= out_half_nxt;
      seq_active_r <= seq_active_nxt;
      seq_line_r   <= seq_line_nxt;
      seq_pair_r   <= seq_pair_nxt;
    end
  end

  // half hand-over between loads and output
  always_comb begin
    half_state_nxt = half_state_r;
    if (load_start) begin
      half_state_nxt[load_half_r] = HALF_LOADING;
    end
    if (load_done) begin
      half_state_nxt[load_half_r] = HALF_READY;
    end
    if (seq_begin) begin
      half_state_nxt[out_half_r] = HALF_OUTPUT;
    end
    if (emit_r && seq_block_end) begin
      half_state_nxt[out_half_r] = HALF_FREE;
    end
    if (seq_chain) begin
      half_state_nxt[!out_half_r] = HALF_OUTPUT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int h = 0; h < 2; h++) begin
        half_state_r[h] <= HALF_FREE;
      end
    end else begin
      half_state_r <= half_state_nxt;
    end
  end

  // ===========================================================================
  // Window and current pixel stores
  // ===========================================================================

  // Even and odd window lines sit in separate RAMs so that lines j and j+1 of
  // every reference are read in the same cycle. The read enables and
  // addresses are kept once per reference, so each flop drives the macros of
  // its own reference only.
  logic [  NUM_REFS-1:0]                  read_en_r;
  logic [  NUM_REFS-1:0][EVEN_ADDR_W-1:0] read_even_addr_r;
  logic [  NUM_REFS-1:0][ ODD_ADDR_W-1:0] read_odd_addr_r;
  logic                                   read_cur_en_r;
  logic [CUR_ADDR_W-1:0]                  read_cur_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_en_r        <= '0;
      read_even_addr_r <= '0;
      read_odd_addr_r  <= '0;
      read_cur_en_r    <= 1'b0;
      read_cur_addr_r  <= '0;
    end else begin
      for (int k = 0; k < NUM_REFS; k++) begin
        read_en_r[k]        <= emit_nxt;
        read_even_addr_r[k] <= read_even_of(out_half_nxt, seq_line_nxt);
        read_odd_addr_r[k]  <= odd_address(out_half_nxt, seq_line_nxt[3:1]);
      end
      read_cur_en_r   <= emit_nxt;
      read_cur_addr_r <= {out_half_nxt, seq_line_nxt};
    end
  end

  // Window lines of a reference arrive in order, so each reference steps its
  // own even and odd write addresses instead of decoding the line count.
  logic [NUM_REFS-1:0]                  write_odd_r;
  logic [NUM_REFS-1:0][EVEN_ADDR_W-1:0] write_even_addr_r;
  logic [NUM_REFS-1:0][ ODD_ADDR_W-1:0] write_odd_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_odd_r       <= '0;
      write_even_addr_r <= '0;
      write_odd_addr_r  <= '0;
    end else begin
      for (int k = 0; k < NUM_REFS; k++) begin
        if (load_start) begin
          write_odd_r[k]       <= 1'b0;
          write_even_addr_r[k] <= even_address(load_half_r, 4'd0);
          write_odd_addr_r[k]  <= odd_address(load_half_r, 3'd0);
        end else if (win_we[k]) begin
          write_odd_r[k] <= !write_odd_r[k];
          if (write_odd_r[k]) begin
            write_odd_addr_r[k] <= write_odd_addr_r[k] + 1'b1;
          end else begin
            write_even_addr_r[k] <= write_even_addr_r[k] + 1'b1;
          end
        end
      end
    end
  end

  logic [NUM_REFS-1:0][WIN_W-1:0] even_rdata;
  logic [NUM_REFS-1:0][WIN_W-1:0] odd_rdata;
  logic [  WORD_W-1:0]            cur_rdata;

  for (genvar k = 0; k < NUM_REFS; k++) begin : g_window
    logic even_we;
    logic odd_we;

    assign even_we = win_we[k] && !write_odd_r[k];
    assign odd_we  = win_we[k] && write_odd_r[k];

    vtnr_ram_1r1w #(
        .DEPTH(EVEN_DEPTH),
        .WIDTH(WIN_W)
    ) u_even (
        .i_clk    (i_clk),
        .i_wr_en  (even_we),
        .i_wr_addr(write_even_addr_r[k]),
        .i_wr_data(win_wdata[k]),
        .i_rd_en  (read_en_r[k]),
        .i_rd_addr(read_even_addr_r[k]),
        .o_rd_data(even_rdata[k])
    );

    vtnr_ram_1r1w #(
        .DEPTH(ODD_DEPTH),
        .WIDTH(WIN_W)
    ) u_odd (
        .i_clk    (i_clk),
        .i_wr_en  (odd_we),
        .i_wr_addr(write_odd_addr_r[k]),
        .i_wr_data(win_wdata[k]),
        .i_rd_en  (read_en_r[k]),
        .i_rd_addr(read_odd_addr_r[k]),
        .o_rd_data(odd_rdata[k])
    );
  end

  vtnr_ram_1r1w #(
      .DEPTH(CUR_DEPTH),
      .WIDTH(WORD_W)
  ) u_current (
      .i_clk    (i_clk),
      .i_wr_en  (cur_we),
      .i_wr_addr({load_half_r, cur_line}),
      .i_wr_data(cur_wdata),
      .i_rd_en  (read_cur_en_r),
      .i_rd_addr(read_cur_addr_r),
      .o_rd_data(cur_rdata)
  );

  // ===========================================================================
  // Beat pipeline
  // ===========================================================================

  vtnr_warp_beat u_beat (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_emit      (emit_r),
      .o_room      (beat_room),
      .i_ctx       (half_block_r[out_half_r].ctx),
      .i_rowseq    (half_block_r[out_half_r].rowseq),
      .i_lb_line   (half_block_r[out_half_r].lb_line),
      .i_bx        (half_block_r[out_half_r].bx),
      .i_by        (half_block_r[out_half_r].by),
      .i_row_last  (half_block_r[out_half_r].row_last),
      .i_frame_last(half_block_r[out_half_r].frame_last),
      .i_vec       (half_block_r[out_half_r].vec),
      .i_block16   (seq_block16),
      .i_use       (half_use_r[out_half_r]),
      .i_line      (seq_line_r),
      .i_pair      (seq_pair_r),
      .i_even_rdata(even_rdata),
      .i_odd_rdata (odd_rdata),
      .i_cur_rdata (cur_rdata),
      .o_beat_valid(o_beat_valid),
      .i_beat_ready(i_beat_ready),
      .o_beat      (o_beat)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid && !o_desc_ready |=> i_desc_valid && $stable(
      i_desc
  ));
  a_load_half_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_start |-> half_state_r[load_half_r] == HALF_FREE);
  a_output_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seq_active_r |-> half_state_r[out_half_r] == HALF_OUTPUT);
  a_done_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_done |-> half_state_r[load_half_r] == HALF_LOADING);
  a_rec_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_done |-> !rec_valid_r);
  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));
  a_rec_failed_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid |-> (o_rec.failed & ~i_ctx_table[o_rec.ctx].ref_avail) == '0);
  a_window_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit_r |-> (5'(seq_line_r) + 5'd1 <= (seq_block16 ? 5'd16 : 5'd8)));
  a_emit_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit_r |-> seq_active_r);

  // every reference the load reads has a posted window
  logic [NUM_REFS-1:0] readable;

  always_comb begin
    for (int k = 0; k < NUM_REFS; k++) begin
      readable[k] = i_ctx_table[head.ctx].ref_avail[k] && !head.failed[k] &&
                    (head_first || !sticky_r[head.ctx][k]);
    end
  end

  a_source_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_start |-> (readable & ~head.posted) == '0);

  // registered reads match the sequence they were issued for
  a_read_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_cur_en_r == emit_r && (!emit_r || read_cur_addr_r == {out_half_r, seq_line_r}));

  // Posted windows of blocks accepted and not yet released. A block holds its
  // handles from the descriptor queue to the end of its load.
  logic        desc_push;
  int unsigned posted_open_r[NUM_REFS];

  assign desc_push = i_desc_valid && o_desc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_REFS; k++) begin
        posted_open_r[k] <= 0;
      end
    end else begin
      for (int k = 0; k < NUM_REFS; k++) begin
        posted_open_r[k] <= posted_open_r[k] + 32'(desc_push && i_desc.posted[k]) -
                            32'(release_push[k]);
      end
    end
  end

  // handles are released in the ring order in which the cache gives them out
  handle_t [NUM_REFS-1:0] release_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_next_r <= '0;
    end else begin
      for (int k = 0; k < NUM_REFS; k++) begin
        if (o_release_valid[k] && i_release_ready[k]) begin
          release_next_r[k] <= release_next_r[k] + 1'b1;
        end
      end
    end
  end

  // store addresses match the lines they stand for
  logic [NUM_REFS-1:0] read_window_ok;
  logic [NUM_REFS-1:0] write_window_ok;

  always_comb begin
    for (int k = 0; k < NUM_REFS; k++) begin
      read_window_ok[k] = read_en_r[k] == emit_r;
      if (emit_r) begin
        read_window_ok[k] = read_window_ok[k] &&
            read_even_addr_r[k] == read_even_of(out_half_r, seq_line_r) &&
            read_odd_addr_r[k] == odd_address(out_half_r, seq_line_r[3:1]);
      end
      if (write_odd_r[k]) begin
        write_window_ok[k] = win_line[k][0] &&
            write_odd_addr_r[k] == odd_address(load_half_r, win_line[k][3:1]);
      end else begin
        write_window_ok[k] = !win_line[k][0] &&
            write_even_addr_r[k] == even_address(load_half_r, win_line[k][4:1]);
      end
    end
  end

  for (genvar k = 0; k < NUM_REFS; k++) begin : g_ref_check
    a_read_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_window_ok[k]);
    a_write_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) win_we[k] |-> write_window_ok[k]);
    a_release_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) release_push[k] |-> release_room[k]);
    a_release_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid[k] && !i_release_ready[k] |=> o_release_valid[k] && $stable(
        o_release_handle[k]
    ));
    a_release_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_valid[k] && i_release_ready[k] |-> o_release_handle[k] == release_next_r[k]);
    a_release_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!release_push[k] || posted_open_r[k] != 0) &&
      posted_open_r[k] <= 32'(desc_count) + 32'(load_busy));
  end
`endif

endmodule
