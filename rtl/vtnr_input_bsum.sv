// =============================================================================
// vtnr_input_bsum.sv : edge-replicated block sums of the input rows
// =============================================================================

module vtnr_input_bsum
  import vtnr_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 2 * MAX_WIDTH / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // one pixel of the frame, accepted or filled
    input logic               i_valid,
    input logic [PIXEL_W-1:0] i_pix,
    input logic [   BX_W-1:0] i_bx,
    input logic               i_block_first,    // first column of the block
    input logic               i_block_last,     // last column of the block inside the frame
    input logic [        3:0] i_column_copies,  // block columns past W-1, copies of this pixel
    input logic               i_line_first,     // first line of the block row
    input logic               i_line_last,      // last line of the block row inside the frame
    input logic [        4:0] i_line_weight,    // times this line counts, lines past H-1 included

    output logic             o_bsum_valid,
    input  logic             i_bsum_ready,
    output logic [SUM_W-1:0] o_bsum
);

  localparam int unsigned COLUMNS = MAX_WIDTH / 8;
  localparam int unsigned COLUMN_W = $clog2(COLUMNS);
  localparam int unsigned LINE_SUM_W = PIXEL_W + 4;  // 16 pixels of one line
  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 5);

  logic [LINE_SUM_W-1:0] run_r;
  logic [LINE_SUM_W-1:0] run_sum;
  logic                  acc_rd_en;
  logic                  acc_rd_pending_r;
  logic [     SUM_W-1:0] acc_rdata;
  logic [     SUM_W-1:0] acc_hold_r;
  logic [     SUM_W-1:0] acc_value;

  logic                  s2_valid_r;
  logic [LINE_SUM_W-1:0] s2_run_r;
  logic [   PIXEL_W-1:0] s2_pix_r;
  logic [           3:0] s2_copies_r;
  logic                  s2_line_first_r;
  logic                  s2_line_last_r;
  logic [           4:0] s2_weight_r;
  logic [  COLUMN_W-1:0] s2_column_r;

  logic                  s3_valid_r;
  logic [LINE_SUM_W-1:0] s3_line_sum_r;
  logic [     SUM_W-1:0] s3_acc_r;
  logic                  s3_line_last_r;
  logic [           4:0] s3_weight_r;
  logic [  COLUMN_W-1:0] s3_column_r;

  logic                  s4_valid_r;
  logic [     SUM_W-1:0] s4_sum_r;
  logic                  s4_line_last_r;
  logic [  COLUMN_W-1:0] s4_column_r;

  logic                  out_ready;
  logic [   COUNT_W-1:0] out_count;

  // ===========================================================================
  // Line sum of one block
  // ===========================================================================

  assign run_sum = (i_block_first ? '0 : run_r) + LINE_SUM_W'(i_pix);

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      run_r <= run_sum;
    end
  end

  // ===========================================================================
  // Column accumulator read
  // ===========================================================================

  // The read is issued at the first column of a block. Its data lands before
  // or with the block's last column in stage 2 and is held until then.
  assign acc_rd_en = i_valid && i_block_first && !i_line_first;
  assign acc_value = acc_rd_pending_r ? acc_rdata : acc_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_rd_pending_r <= 1'b0;
    end else begin
      acc_rd_pending_r <= acc_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_rd_pending_r) begin
      acc_hold_r <= acc_rdata;
    end
  end

  vtnr_ram_1r1w #(
      .DEPTH(COLUMNS),
      .WIDTH(SUM_W)
  ) u_acc_ram (
      .i_clk    (i_clk),
      .i_wr_en  (s4_valid_r && !s4_line_last_r),
      .i_wr_addr(s4_column_r),
      .i_wr_data(s4_sum_r),
      .i_rd_en  (acc_rd_en),
      .i_rd_addr(COLUMN_W'(i_bx)),
      .o_rd_data(acc_rdata)
  );

  // ===========================================================================
  // Stages 2 to 4
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= i_valid && i_block_last;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_block_last) begin
      s2_run_r        <= run_sum;
      s2_pix_r        <= i_pix;
      s2_copies_r     <= i_column_copies;
      s2_line_first_r <= i_line_first;
      s2_line_last_r  <= i_line_last;
      s2_weight_r     <= i_line_last ? i_line_weight : 5'd1;
      s2_column_r     <= COLUMN_W'(i_bx);
    end
  end

  // right-edge copies
  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_line_sum_r  <= s2_run_r + LINE_SUM_W'(s2_pix_r) * LINE_SUM_W'(s2_copies_r);
      s3_acc_r       <= s2_line_first_r ? '0 : acc_value;
      s3_line_last_r <= s2_line_last_r;
      s3_weight_r    <= s2_weight_r;
      s3_column_r    <= s2_column_r;
    end
  end

  // bottom-edge copies
  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_sum_r       <= s3_acc_r + SUM_W'(s3_line_sum_r) * SUM_W'(s3_weight_r);
      s4_line_last_r <= s3_line_last_r;
      s4_column_r    <= s3_column_r;
    end
  end

  // ===========================================================================
  // Output FIFO
  // ===========================================================================

  vtnr_fifo_ram #(
      .WIDTH(SUM_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s4_valid_r && s4_line_last_r),
      .o_ready(out_ready),
      .i_data (s4_sum_r),
      .o_valid(o_bsum_valid),
      .i_ready(i_bsum_ready),
      .o_data (o_bsum),
      .o_count(out_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s4_valid_r && s4_line_last_r |-> out_ready);
  a_bsum_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bsum_valid && !i_bsum_ready |=> o_bsum_valid && $stable(
      o_bsum
  ));
  a_out_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(out_count) <= OUT_DEPTH + 3);
  a_column_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (32'(i_bx) < COLUMNS));
`endif

endmodule
