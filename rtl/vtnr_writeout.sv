// =============================================================================
// vtnr_writeout.sv : history write-out of block rows in strip layout
// =============================================================================

module vtnr_writeout
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t [NUM_CTX-1:0] i_ctx_table,
    input logic               i_row_done,
    input row_t               i_row,

    // line buffer reads
    output logic                 o_lb_req_valid,
    input  logic                 i_lb_req_ready,
    output lb_req_t              o_lb_req,
    input  logic                 i_lb_rsp_valid,
    input  logic    [WORD_W-1:0] i_lb_rsp_data,

    output wo_progress_t                 o_progress,
    output logic         [LINESEQ_W-1:0] o_lines_released,

    // DMA write requester
    output logic                     o_wr_req_valid,
    input  logic                     i_wr_req_ready,
    output dma_wr_req_t              o_wr_req,
    output logic                     o_wr_data_valid,
    input  logic                     i_wr_data_ready,
    output logic        [WORD_W-1:0] o_wr_data
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // The ring holds six block rows at B = 8, so up to six can wait here.
  localparam int unsigned ROW_DEPTH = 8;
  localparam int unsigned DATA_DEPTH = 2 * MAX_BLOCK;
  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned ROW_COUNT_W = $clog2(ROW_DEPTH + 1);
  localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 5);
  localparam int unsigned CREDIT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned LINE_W = $clog2(MAX_BLOCK);

  typedef enum logic [1:0] {
    S_IDLE,
    S_LOAD,
    S_READ
  } state_e;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  state_e                         state_r;
  logic                           row_fifo_ready;
  logic                           row_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The decimated ring group of a row is for the coarse estimator only.
  row_t                           row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ ROW_COUNT_W-1:0] row_count;
  logic                           row_pop;

  /* verilator lint_off UNUSEDSIGNAL */
  // The write-out takes only the size and slot of a context.
  ctx_t                           ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       DIM_W-1:0] row_top;
  logic        [       DIM_W-1:0] lines_left;

  logic                           block16_r;
  logic        [     STRIP_W-1:0] strips_m1_r;
  logic        [      ADDR_W-1:0] strip_step_r;
  logic        [      ADDR_W-1:0] strip_addr_r;
  logic        [      LINE_W-1:0] line_max_r;
  logic        [      LINE_W-1:0] block_m1;
  logic        [      SLOT_W-1:0] slot_r;

  logic        [     STRIP_W-1:0] strip_r;
  logic        [      LINE_W-1:0] line_r;
  logic        [      LINE_W-1:0] line_used;
  logic        [     LB_LINE_W:0] ring_sum;
  logic        [   LB_LINE_W-1:0] ring_line;
  logic                           strip_start;
  logic                           strip_end;
  logic                           row_end;
  logic                           take;
  logic        [    CREDIT_W-1:0] credit_r;
  logic                           data_pop;
  logic        [             1:0] last_beat_r;
  logic        [ REQ_COUNT_W-1:0] strips_ready_r;

  dma_wr_req_t                    req;
  logic                           req_fifo_ready;
  logic                           req_fifo_valid;
  logic        [ REQ_COUNT_W-1:0] req_count;
  logic                           req_pop;
  logic                           data_ready;
  logic        [DATA_COUNT_W-1:0] data_count;

  logic        [    ROWSEQ_W-1:0] rowseq_r;
  logic        [     STRIP_W-1:0] strips_read_r;
  logic        [   LINESEQ_W-1:0] lines_released_r;

  // ===========================================================================
  // Row FIFO
  // ===========================================================================

  vtnr_fifo #(
      .WIDTH($bits(row_t)),
      .DEPTH(ROW_DEPTH)
  ) u_row_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_row_done),
      .o_ready(row_fifo_ready),
      .i_data (i_row),
      .o_valid(row_valid),
      .i_ready(row_pop),
      .o_data (row),
      .o_count(row_count)
  );

  // ===========================================================================
  // Row settings
  // ===========================================================================

  assign ctx = i_ctx_table[row.ctx];

  assign row_top    = ctx.cfg.block16 ? DIM_W'(row.by) << 4 : DIM_W'(row.by) << 3;
  assign lines_left = ctx.cfg.height - row_top - 1'b1;
  assign block_m1   = block16_r ? LINE_W'(15) : LINE_W'(7);

  always_ff @(posedge i_clk) begin
    if (state_r == S_LOAD) begin
      block16_r    <= ctx.cfg.block16;
      strips_m1_r  <= ctx.geom.strips - 1'b1;
      strip_step_r <= ADDR_W'({ctx.geom.height_pad, 5'b0});
      slot_r       <= ctx.slot;
      strip_addr_r <= {slot_base_of(ctx.cfg, ctx.slot), PAGE_BITS'(0)} + ADDR_W'({row_top, 5'b0});
      // lines past H-1 of the last row read line H-1
      if (row.frame_last && (lines_left < DIM_W'(ctx.cfg.block16 ? 15 : 7))) begin
        line_max_r <= LINE_W'(lines_left);
      end else begin
        line_max_r <= ctx.cfg.block16 ? LINE_W'(15) : LINE_W'(7);
      end
    end else if (take && strip_start) begin
      strip_addr_r <= strip_addr_r + strip_step_r;
    end
  end

  // ===========================================================================
  // Line-buffer reads
  // ===========================================================================

  assign line_used = (line_r > line_max_r) ? line_max_r : line_r;
  assign ring_sum = (LB_LINE_W + 1)'(row.lb_line) + (LB_LINE_W + 1)'(line_used);
  assign ring_line = (32'(ring_sum) >= LB_LINES) ? LB_LINE_W'(ring_sum - (LB_LINE_W + 1)'(LB_LINES))
                                                 : LB_LINE_W'(ring_sum);

  assign strip_start = (line_r == '0);
  assign strip_end = (line_r == block_m1);
  assign row_end = strip_end && (strip_r == strips_m1_r);

  // A strip starts only with a free request entry, and every read holds a
  // data entry until the DMA takes the beat.
  assign o_lb_req_valid = (state_r == S_READ) && (credit_r != CREDIT_W'(DATA_DEPTH))
                       && !(strip_start && !req_fifo_ready);
  assign o_lb_req.write = 1'b0;
  assign o_lb_req.line = ring_line;
  assign o_lb_req.word = LB_WORD_W'(strip_r);
  assign o_lb_req.wdata = '0;
  assign take = o_lb_req_valid && i_lb_req_ready;
  assign row_pop = take && row_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      strip_r <= '0;
      line_r  <= '0;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (row_valid) begin
            state_r <= S_LOAD;
          end
        end
        S_LOAD: begin
          state_r <= S_READ;
          strip_r <= '0;
          line_r  <= '0;
        end
        default: begin
          if (take) begin
            if (strip_end) begin
              line_r  <= '0;
              strip_r <= strip_r + 1'b1;
              if (row_end) begin
                state_r <= S_IDLE;
              end
            end else begin
              line_r <= line_r + 1'b1;
            end
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Requests and data
  // ===========================================================================

  assign req.addr     = strip_addr_r;
  assign req.beats    = block16_r ? REQ_BEATS_W'(16) : REQ_BEATS_W'(8);
  assign req.ctx      = row.ctx;
  assign req.slot     = slot_r;
  assign req.row      = row.by;
  assign req.row_last = (strip_r == strips_m1_r);

  vtnr_fifo #(
      .WIDTH($bits(dma_wr_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take && strip_start),
      .o_ready(req_fifo_ready),
      .i_data (req),
      .o_valid(req_fifo_valid),
      .i_ready(req_pop),
      .o_data (o_wr_req),
      .o_count(req_count)
  );

  // A request is offered once every beat of its strip is in the data FIFO.
  assign o_wr_req_valid = req_fifo_valid && (strips_ready_r != '0);
  assign req_pop        = o_wr_req_valid && i_wr_req_ready;
  assign data_pop       = o_wr_data_valid && i_wr_data_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r       <= '0;
      last_beat_r    <= '0;
      strips_ready_r <= '0;
    end else begin
      credit_r       <= credit_r + CREDIT_W'(take) - CREDIT_W'(data_pop);
      last_beat_r    <= {last_beat_r[0], take && strip_end};
      strips_ready_r <= strips_ready_r + REQ_COUNT_W'(last_beat_r[1]) - REQ_COUNT_W'(req_pop);
    end
  end

  vtnr_fifo_ram #(
      .WIDTH(WORD_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_lb_rsp_valid),
      .o_ready(data_ready),
      .i_data (i_lb_rsp_data),
      .o_valid(o_wr_data_valid),
      .i_ready(i_wr_data_ready),
      .o_data (o_wr_data),
      .o_count(data_count)
  );

  // ===========================================================================
  // Progress and line release
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rowseq_r         <= '0;
      strips_read_r    <= '0;
      lines_released_r <= '0;
    end else if (take && strip_end) begin
      if (row_end) begin
        rowseq_r         <= rowseq_r + 1'b1;
        strips_read_r    <= '0;
        lines_released_r <= lines_released_r + (block16_r ? LINESEQ_W'(16) : LINESEQ_W'(8));
      end else begin
        strips_read_r <= strips_read_r + 1'b1;
      end
    end
  end

  assign o_progress.rowseq      = rowseq_r;
  assign o_progress.strips_read = strips_read_r;
  assign o_lines_released       = lines_released_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_row_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_done |-> row_fifo_ready);
  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_LOAD |-> row.rowseq == rowseq_r);
  a_row_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(row_count) <= ROW_DEPTH);
  a_data_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lb_rsp_valid |-> data_ready);
  a_data_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(data_count) <= 32'(credit_r));
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> ##LB_RD_LATENCY i_lb_rsp_valid);
  a_strips_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strips_ready_r <= req_count);
  a_progress_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 (o_progress == $past(
      o_progress
  )) || (o_progress.rowseq == $past(
      o_progress.rowseq
  ) && o_progress.strips_read == $past(
      o_progress.strips_read
  ) + 1'b1) || (o_progress.rowseq == $past(
      o_progress.rowseq
  ) + 1'b1 && o_progress.strips_read == '0));
  a_lb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lb_req_valid && !i_lb_req_ready |=> o_lb_req_valid && $stable(
      o_lb_req
  ));
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));
  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(
      o_wr_data
  ));

  // beats of taken requests not yet sent
  int unsigned owed_beats;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_beats <= 0;
    end else begin
      owed_beats <= owed_beats + (req_pop ? 32'(o_wr_req.beats) : 0) - (data_pop ? 1 : 0);
    end
  end

  a_data_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_pop |-> owed_beats != 0);
  a_data_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(data_count) >= owed_beats + (o_wr_req_valid ? 32'(o_wr_req.beats) : 0));
`endif

endmodule
