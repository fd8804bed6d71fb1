// =============================================================================
// vtnr_coarse_search.sv : SADs of every coarse candidate
// =============================================================================

module vtnr_coarse_search
  import vtnr_pkg::*;
#(
    localparam int unsigned ROWS    = 4 + 2 * MAX_COARSE,  // 12 window rows
    localparam int unsigned COLUMNS = 8 + 2 * MAX_COARSE,  // 16 window columns
    localparam int unsigned STEP_W  = 4,                   // signed, -4 to 4
    localparam int unsigned PLAIN_W = PIXEL_W + 6          // SAD of up to 32 samples
) (
    input logic i_clk,
    input logic i_rst_n,

    // one block, taken when i_start is high and o_busy low
    input logic                                      i_start,
    input logic [ROWS-1:0][COLUMNS-1:0][PIXEL_W-1:0] i_window,         // [row][column]
    input logic [     3:0][        7:0][PIXEL_W-1:0] i_cur,            // [line][sample]
    input logic [     7:0][        2:0]              i_column_offset,
    input logic [     3:0][        1:0]              i_row_offset,
    input logic [     2:0]                           i_steps,          // C, 1 to 4
    input logic                                      i_wide,           // 8 columns, else 4
    input logic                                      i_zero_mean,

    output logic o_busy,
    output logic o_done,  // with the last SADs

    // SAD of every candidate, two a cycle
    output logic        [1:0]              o_sad_valid,
    output logic signed [1:0][ STEP_W-1:0] o_sad_x,
    output logic signed [1:0][ STEP_W-1:0] o_sad_y,
    output logic        [1:0][PLAIN_W-1:0] o_sad
);

  localparam int unsigned COL_W = $clog2(COLUMNS);
  localparam int unsigned SAMPLES = 32;
  localparam int unsigned DIFF_W = PIXEL_W + 1;  // signed ref - cur
  localparam int unsigned DEV_W = PIXEL_W + 2;  // signed ref - cur - offset
  localparam int unsigned QUAD_W = PIXEL_W + 4;  // four deviations, or four samples
  localparam int unsigned TOTAL_W = PIXEL_W + 7;  // signed Sr - Sc + N / 2
  localparam int unsigned DEPTH = 8;  // last issue to last SADs

  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [DEV_W-1:0] dev_t;
  typedef logic signed [TOTAL_W-1:0] sum_t;

  typedef struct packed {
    step_t x;
    step_t y;
  } cand_t;

  // ===========================================================================
  // Block registers
  // ===========================================================================

  logic  [   ROWS-1:0][COLUMNS-1:0][PIXEL_W-1:0] window_r;
  logic  [        3:0][        7:0][PIXEL_W-1:0] cur_r;
  logic  [        7:0][        2:0]              column_offset_r;
  logic  [        3:0][        1:0]              row_offset_r;
  step_t                                         steps_r;
  logic                                          wide_r;
  logic                                          zero_mean_r;
  logic  [SAMPLES-1:0]                           used;

  logic                                          take;
  logic                                          prime_r;
  logic                                          issue_r;
  step_t                                         cand_x_r;
  step_t                                         cand_y_r;
  logic                                          row_step;
  logic  [  DEPTH-1:0]                           drain_r;

  assign take = i_start && !o_busy;

  always_ff @(posedge i_clk) begin
    if (take) begin
      cur_r           <= i_cur;
      column_offset_r <= i_column_offset;
      row_offset_r    <= i_row_offset;
      steps_r         <= step_t'(i_steps);
      wide_r          <= i_wide;
      zero_mean_r     <= i_zero_mean;
    end
  end

  // samples of the support, four or eight columns of each line
  always_comb begin
    for (int k = 0; k < SAMPLES; k++) begin
      used[k] = wide_r || ((k % 8) < 4);
    end
  end

  // The window moves up one row whenever the first candidate of a pair moves
  // to the next row, so a pair reads only rows 0 to 4.
  always_ff @(posedge i_clk) begin
    if (take) begin
      window_r <= i_window;
    end else if (issue_r && row_step) begin
      for (int row = 0; row < ROWS - 1; row++) begin
        window_r[row] <= window_r[row+1];
      end
    end
  end

  // ===========================================================================
  // Current support sum
  // ===========================================================================

  // The first pair issues two cycles after the block is taken, so Sc is
  // summed over three stages and reaches stage 3 with it. The offset adds
  // N / 2 - Sc to each candidate's Sr.
  logic [7:0][QUAD_W-1:0] cur_quad_r;
  sum_t [3:0]             cur_half_r;
  sum_t                   bias_r;

  always_ff @(posedge i_clk) begin
    logic [QUAD_W-1:0] quad;
    for (int q = 0; q < 8; q++) begin
      quad = '0;
      for (int k = 4 * q; k < 4 * q + 4; k++) begin
        if (used[k]) quad += QUAD_W'(cur_r[k/8][k%8]);
      end
      cur_quad_r[q] <= quad;
    end
    cur_half_r[0] <= sum_t'(cur_quad_r[0]) + sum_t'(cur_quad_r[1]) -
                     (wide_r ? sum_t'(16) : sum_t'(8));
    for (int h = 1; h < 4; h++) begin
      cur_half_r[h] <= sum_t'(cur_quad_r[2*h]) + sum_t'(cur_quad_r[2*h+1]);
    end
    bias_r <= -(cur_half_r[0] + cur_half_r[1] + cur_half_r[2] + cur_half_r[3]);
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
      prime_r <= 1'b0;
      issue_r <= 1'b0;
    end else begin
      prime_r <= take;
      if (prime_r) begin
        issue_r <= 1'b1;
      end else if (walk_last) begin
        issue_r <= 1'b0;
      end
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

  logic [DEPTH-1:0][1:0] valid_r;  // [stage - 1]

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      drain_r <= '0;
    end else begin
      valid_r <= {valid_r[DEPTH-2:0], {second_valid, issue_r}};
      drain_r <= {drain_r[DEPTH-2:0], issue_r && walk_last};
    end
  end

  // ===========================================================================
  // Stage 1: reference samples of both candidates
  // ===========================================================================

  cand_t [1:0]                           cand_s1_r;
  logic  [1:0][SAMPLES-1:0][PIXEL_W-1:0] ref_s1_r;

  // Column indexes past the window select nothing, so no read passes the end.
  function automatic logic [PIXEL_W-1:0] pick(input logic [COLUMNS-1:0][PIXEL_W-1:0] line,
                                              input logic [COL_W-1:0] column);
    logic [PIXEL_W-1:0] value;
    value = '0;
    for (int k = 0; k < COLUMNS; k++) begin
      if (column == COL_W'(k)) value = line[k];
    end
    return value;
  endfunction

  always_ff @(posedge i_clk) begin
    logic [COL_W-1:0] column;
    logic [      2:0] row;
    cand_s1_r <= {second, first};
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < 8; i++) begin
        column = COL_W'(column_offset_r[i]) + COL_W'(steps_r) + COL_W'(first.x);
        ref_s1_r[0][8*j+i] <= pick(window_r[row_offset_r[j]], column);
        column = COL_W'(column_offset_r[i]) + COL_W'(steps_r) + COL_W'(second.x);
        row    = 3'(row_offset_r[j]) + 3'(second_wraps);
        ref_s1_r[1][8*j+i] <= pick(window_r[row], column);
      end
    end
  end

  // ===========================================================================
  // Stage 2: differences and reference quads
  // ===========================================================================

  cand_t [1:0]                          cand_s2_r;
  diff_t [1:0][SAMPLES-1:0]             diff_s2_r;
  logic  [1:0][        7:0][QUAD_W-1:0] ref_quad_s2_r;

  always_ff @(posedge i_clk) begin
    logic [QUAD_W-1:0] quad;
    cand_s2_r <= cand_s1_r;
    for (int c = 0; c < 2; c++) begin
      for (int k = 0; k < SAMPLES; k++) begin
        diff_s2_r[c][k] <= used[k] ?
            diff_t'({1'b0, ref_s1_r[c][k]}) - diff_t'({1'b0, cur_r[k/8][k%8]}) : diff_t'(0);
      end
      for (int q = 0; q < 8; q++) begin
        quad = '0;
        for (int k = 4 * q; k < 4 * q + 4; k++) begin
          if (used[k]) quad += QUAD_W'(ref_s1_r[c][k]);
        end
        ref_quad_s2_r[c][q] <= quad;
      end
    end
  end

  // ===========================================================================
  // Stages 3 and 4: level offset
  // ===========================================================================

  // off = (Sr - Sc + N/2) >>> log2(N), zero unless the frame is compounded
  cand_t [1:0]              cand_s3_r;
  diff_t [1:0][SAMPLES-1:0] diff_s3_r;
  sum_t  [1:0][        3:0] half_s3_r;
  cand_t [1:0]              cand_s4_r;
  diff_t [1:0][SAMPLES-1:0] diff_s4_r;
  dev_t  [1:0]              offset_s4_r;

  always_ff @(posedge i_clk) begin
    cand_s3_r <= cand_s2_r;
    diff_s3_r <= diff_s2_r;
    for (int c = 0; c < 2; c++) begin
      half_s3_r[c][0] <= bias_r + sum_t'(ref_quad_s2_r[c][0]) + sum_t'(ref_quad_s2_r[c][1]);
      for (int h = 1; h < 4; h++) begin
        half_s3_r[c][h] <= sum_t'(ref_quad_s2_r[c][2*h]) + sum_t'(ref_quad_s2_r[c][2*h+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sum_t total;
    cand_s4_r <= cand_s3_r;
    diff_s4_r <= diff_s3_r;
    for (int c = 0; c < 2; c++) begin
      total = half_s3_r[c][0] + half_s3_r[c][1] + half_s3_r[c][2] + half_s3_r[c][3];
      if (!zero_mean_r) begin
        offset_s4_r[c] <= '0;
      end else if (wide_r) begin
        offset_s4_r[c] <= dev_t'(total >>> 5);
      end else begin
        offset_s4_r[c] <= dev_t'(total >>> 4);
      end
    end
  end

  // ===========================================================================
  // Stage 5: absolute deviations
  // ===========================================================================

  cand_t [1:0]                         cand_s5_r;
  logic  [1:0][SAMPLES-1:0][DEV_W-2:0] dev_s5_r;

  always_ff @(posedge i_clk) begin
    dev_t below;
    dev_t above;
    cand_s5_r <= cand_s4_r;
    for (int c = 0; c < 2; c++) begin
      for (int k = 0; k < SAMPLES; k++) begin
        below = dev_t'(diff_s4_r[c][k]) - offset_s4_r[c];
        above = offset_s4_r[c] - dev_t'(diff_s4_r[c][k]);
        if (!used[k]) begin
          dev_s5_r[c][k] <= '0;
        end else begin
          dev_s5_r[c][k] <= (DEV_W - 1)'((below < 0) ? above : below);
        end
      end
    end
  end

  // ===========================================================================
  // Stages 6 to 8: sums
  // ===========================================================================

  cand_t [1:0]                           cand_s6_r;
  logic  [1:0][        7:0][ QUAD_W-1:0] quad_s6_r;
  cand_t [1:0]                           cand_s7_r;
  logic  [1:0][        1:0][PLAIN_W-1:0] half_s7_r;
  cand_t [1:0]                           cand_s8_r;
  logic  [1:0][PLAIN_W-1:0]              plain_s8_r;

  always_ff @(posedge i_clk) begin
    cand_s6_r <= cand_s5_r;
    for (int c = 0; c < 2; c++) begin
      for (int q = 0; q < 8; q++) begin
        quad_s6_r[c][q] <= QUAD_W'(dev_s5_r[c][4*q]) + QUAD_W'(dev_s5_r[c][4*q+1]) +
                           QUAD_W'(dev_s5_r[c][4*q+2]) + QUAD_W'(dev_s5_r[c][4*q+3]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cand_s7_r <= cand_s6_r;
    for (int c = 0; c < 2; c++) begin
      for (int h = 0; h < 2; h++) begin
        half_s7_r[c][h] <= PLAIN_W'(quad_s6_r[c][4*h]) + PLAIN_W'(quad_s6_r[c][4*h+1]) +
                           PLAIN_W'(quad_s6_r[c][4*h+2]) + PLAIN_W'(quad_s6_r[c][4*h+3]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cand_s8_r <= cand_s7_r;
    for (int c = 0; c < 2; c++) begin
      plain_s8_r[c] <= half_s7_r[c][0] + half_s7_r[c][1];
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================

  assign o_busy = prime_r || issue_r || (|drain_r);
  assign o_done = drain_r[DEPTH-1];

  always_comb begin
    o_sad_valid = valid_r[DEPTH-1];
    for (int c = 0; c < 2; c++) begin
      o_sad_x[c] = cand_s8_r[c].x;
      o_sad_y[c] = cand_s8_r[c].y;
      o_sad[c]   = plain_s8_r[c];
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
      evaluated_r <= evaluated_r + 32'(o_sad_valid[0]) + 32'(o_sad_valid[1]);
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
    o_done |-> evaluated_r + 32'(o_sad_valid[0]) + 32'(o_sad_valid[1]) ==
               32'((2 * steps_r + 1) * (2 * steps_r + 1)));
  a_plain_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !zero_mean_r && (valid_r[3] != '0) |-> offset_s4_r == '0);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
`endif

endmodule
