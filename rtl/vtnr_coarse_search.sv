// =============================================================================
// vtnr_coarse_search.sv : plain SADs of every coarse candidate
// =============================================================================

module vtnr_coarse_search
  import vtnr_pkg::*;
#(
    localparam int unsigned WINDOW = 4 + 2 * MAX_COARSE,  // 12
    localparam int unsigned STEP_W = 4,  // signed, -4 to 4
    localparam int unsigned PLAIN_W = PIXEL_W + 4  // SAD of 16 decimated samples
) (
    input logic i_clk,
    input logic i_rst_n,

    // one block, taken when i_start is high and o_busy low
    input logic                                       i_start,
    input logic [WINDOW-1:0][WINDOW-1:0][PIXEL_W-1:0] i_window,         // [row][column]
    input logic [       3:0][       3:0][PIXEL_W-1:0] i_cur,            // [line][sample]
    input logic [       3:0][       1:0]              i_column_offset,
    input logic [       3:0][       1:0]              i_row_offset,
    input logic [       2:0]                          i_steps,          // C, 1 to 4

    output logic o_busy,
    output logic o_done,  // with the last SADs

    // plain SAD of every candidate, two a cycle
    output logic        [1:0]              o_sad_valid,
    output logic signed [1:0][ STEP_W-1:0] o_sad_x,
    output logic signed [1:0][ STEP_W-1:0] o_sad_y,
    output logic        [1:0][PLAIN_W-1:0] o_sad
);

  localparam int unsigned COL_W = $clog2(WINDOW);
  localparam int unsigned QUAD_W = PIXEL_W + 2;
  localparam int unsigned DEPTH = 4;  // last issue to last SADs

  typedef logic signed [STEP_W-1:0] step_t;

  typedef struct packed {
    step_t x;
    step_t y;
  } cand_t;

  // ===========================================================================
  // Block registers
  // ===========================================================================

  logic  [WINDOW-1:0][WINDOW-1:0][PIXEL_W-1:0] window_r;
  logic  [       3:0][       3:0][PIXEL_W-1:0] cur_r;
  logic  [       3:0][       1:0]              column_offset_r;
  logic  [       3:0][       1:0]              row_offset_r;
  step_t                                       steps_r;

  logic                                        take;
  logic                                        issue_r;
  step_t                                       cand_x_r;
  step_t                                       cand_y_r;
  logic                                        row_step;
  logic  [ DEPTH-1:0]                          drain_r;

  assign take = i_start && !o_busy;

  always_ff @(posedge i_clk) begin
    if (take) begin
      cur_r           <= i_cur;
      column_offset_r <= i_column_offset;
      row_offset_r    <= i_row_offset;
      steps_r         <= step_t'(i_steps);
    end
  end

  // The window moves up one row whenever the first candidate of a pair moves
  // to the next row, so a pair reads only rows 0 to 4.
  always_ff @(posedge i_clk) begin
    if (take) begin
      window_r <= i_window;
    end else if (issue_r && row_step) begin
      for (int row = 0; row < WINDOW - 1; row++) begin
        window_r[row] <= window_r[row+1];
      end
    end
  end

  // ===========================================================================
  // Candidate walk, two a cycle in raster order
  // ===========================================================================

  // With (2C + 1)^2 candidates, an odd count, the last pair holds only (C, C).
  cand_t first;
  cand_t second;
  logic  second_valid;
  logic  second_wraps;
  logic  walk_last;
  step_t next_x;

  always_comb begin
    first.x      = cand_x_r;
    first.y      = cand_y_r;
    second_wraps = (cand_x_r == steps_r);
    second.x     = second_wraps ? -steps_r : cand_x_r + 1'b1;
    second.y     = second_wraps ? cand_y_r + 1'b1 : cand_y_r;
    walk_last    = (cand_x_r == steps_r) && (cand_y_r == steps_r);
    second_valid = issue_r && !walk_last;
    next_x       = cand_x_r + step_t'(2);
    row_step     = (next_x > steps_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
    end else if (take) begin
      issue_r <= 1'b1;
    end else if (walk_last) begin
      issue_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_x_r <= '0;
      cand_y_r <= '0;
    end else if (take) begin
      cand_x_r <= -step_t'(i_steps);
      cand_y_r <= -step_t'(i_steps);
    end else if (issue_r) begin
      if (row_step) begin
        cand_x_r <= next_x - (steps_r + steps_r + 1'b1);
        cand_y_r <= cand_y_r + 1'b1;
      end else begin
        cand_x_r <= next_x;
      end
    end
  end

  // ===========================================================================
  // Pipeline valids
  // ===========================================================================

  logic [1:0] valid_s1_r;
  logic [1:0] valid_s2_r;
  logic [1:0] valid_s3_r;
  logic [1:0] valid_s4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s1_r <= '0;
      valid_s2_r <= '0;
      valid_s3_r <= '0;
      valid_s4_r <= '0;
      drain_r    <= '0;
    end else begin
      valid_s1_r <= {second_valid, issue_r};
      valid_s2_r <= valid_s1_r;
      valid_s3_r <= valid_s2_r;
      valid_s4_r <= valid_s3_r;
      drain_r <= {drain_r[DEPTH-2:0], issue_r && walk_last};
    end
  end

  // ===========================================================================
  // Stage 1: reference samples of both candidates
  // ===========================================================================

  cand_t [1:0]                    cand_s1_r;
  logic  [1:0][15:0][PIXEL_W-1:0] ref_s1_r;

  // Column indexes past the window select nothing, so no read passes the end.
  function automatic logic [PIXEL_W-1:0] pick(input logic [WINDOW-1:0][PIXEL_W-1:0] line,
                                              input logic [COL_W-1:0] column);
    logic [PIXEL_W-1:0] value;
    value = '0;
    for (int k = 0; k < WINDOW; k++) begin
      if (column == COL_W'(k)) value = line[k];
    end
    return value;
  endfunction

  always_ff @(posedge i_clk) begin
    logic [COL_W-1:0] column;
    logic [      2:0] row;
    cand_s1_r <= {second, first};
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < 4; i++) begin
        column = COL_W'(column_offset_r[i]) + COL_W'(steps_r) + COL_W'(first.x);
        ref_s1_r[0][4*j+i] <= pick(window_r[row_offset_r[j]], column);
        column = COL_W'(column_offset_r[i]) + COL_W'(steps_r) + COL_W'(second.x);
        row    = 3'(row_offset_r[j]) + 3'(second_wraps);
        ref_s1_r[1][4*j+i] <= pick(window_r[row], column);
      end
    end
  end

  // ===========================================================================
  // Stage 2: absolute differences
  // ===========================================================================

  cand_t [1:0]                    cand_s2_r;
  logic  [1:0][15:0][PIXEL_W-1:0] diff_s2_r;

  always_ff @(posedge i_clk) begin
    logic [PIXEL_W-1:0] cur;
    logic [PIXEL_W-1:0] sample;
    cand_s2_r <= cand_s1_r;
    for (int c = 0; c < 2; c++) begin
      for (int k = 0; k < 16; k++) begin
        cur    = cur_r[k/4][k%4];
        sample = ref_s1_r[c][k];
        diff_s2_r[c][k] <= (cur > sample) ? cur - sample : sample - cur;
      end
    end
  end

  // ===========================================================================
  // Stages 3 and 4: sums
  // ===========================================================================

  cand_t [1:0]                          cand_s3_r;
  logic  [1:0][        3:0][QUAD_W-1:0] quad_s3_r;
  cand_t [1:0]                          cand_s4_r;
  logic  [1:0][PLAIN_W-1:0]             plain_s4_r;

  always_ff @(posedge i_clk) begin
    cand_s3_r <= cand_s2_r;
    for (int c = 0; c < 2; c++) begin
      for (int q = 0; q < 4; q++) begin
        quad_s3_r[c][q] <= QUAD_W'(diff_s2_r[c][4*q]) + QUAD_W'(diff_s2_r[c][4*q+1]) +
                           QUAD_W'(diff_s2_r[c][4*q+2]) + QUAD_W'(diff_s2_r[c][4*q+3]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cand_s4_r <= cand_s3_r;
    for (int c = 0; c < 2; c++) begin
      plain_s4_r[c] <= PLAIN_W'(quad_s3_r[c][0]) + PLAIN_W'(quad_s3_r[c][1]) +
                       PLAIN_W'(quad_s3_r[c][2]) + PLAIN_W'(quad_s3_r[c][3]);
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================

  assign o_busy = issue_r || (|drain_r);
  assign o_done = drain_r[DEPTH-1];

  always_comb begin
    o_sad_valid = valid_s4_r;
    for (int c = 0; c < 2; c++) begin
      o_sad_x[c] = cand_s4_r[c].x;
      o_sad_y[c] = cand_s4_r[c].y;
      o_sad[c]   = plain_s4_r[c];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  int unsigned evaluated_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || take) begin
      evaluated_r <= 0;
    end else begin
      evaluated_r <= evaluated_r + 32'(valid_s4_r[0]) + 32'(valid_s4_r[1]);
    end
  end

  a_steps_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (i_steps >= 3'd1) && (i_steps <= 3'(MAX_COARSE)));
  a_candidate_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_r |-> (cand_x_r >= -steps_r) && (cand_x_r <= steps_r) &&
                (cand_y_r >= -steps_r) && (cand_y_r <= steps_r));
  a_all_evaluated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> evaluated_r + 32'(valid_s4_r[0]) + 32'(valid_s4_r[1]) ==
               32'((2 * steps_r + 1) * (2 * steps_r + 1)));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
`endif

endmodule
