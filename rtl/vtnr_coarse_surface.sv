// =============================================================================
// vtnr_coarse_surface.sv : sub-sample offset from the coarse SADs
// =============================================================================

module vtnr_coarse_surface
  import vtnr_pkg::*;
#(
    localparam int unsigned STEP_W      = 4,            // signed decimated pixels, -4 to 4
    localparam int unsigned PLAIN_W     = PIXEL_W + 6,  // SAD of up to 32 samples
    localparam int unsigned SUBSAMPLE_W = 3             // signed full pixels, -2 to 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // plain SADs of both banks, held until stage 2 has read them
    input logic [1:0][2*MAX_COARSE:0][2*MAX_COARSE:0][PLAIN_W-1:0] i_table,

    // winner of the search that has just finished
    input logic                     i_start,
    input logic                     i_bank,
    input logic signed [STEP_W-1:0] i_best_x,
    input logic signed [STEP_W-1:0] i_best_y,
    input logic        [       2:0] i_steps,

    // offset of that winner, a fixed number of cycles after i_start
    output logic                          o_valid,
    output logic signed [SUBSAMPLE_W-1:0] o_offset_x,
    output logic signed [SUBSAMPLE_W-1:0] o_offset_y
);

  localparam int unsigned GRID = 2 * MAX_COARSE + 1;  // 9
  localparam int unsigned INDEX_W = $clog2(GRID);
  localparam int unsigned RISE_W = PLAIN_W + 1;  // signed neighbour minus winner
  localparam int unsigned DEN_W = PLAIN_W + 1;  // S- + S+ - 2 x S0
  localparam int unsigned CMP_W = PLAIN_W + 3;  // 4n and 3 x den
  localparam int unsigned STAGES = 6;  // i_start to o_valid

  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [STEP_W:0] near_t;
  typedef logic [PLAIN_W-1:0] plain_t;
  typedef logic signed [RISE_W-1:0] rise_t;
  typedef logic signed [SUBSAMPLE_W-1:0] offset_t;
  typedef plain_t [GRID-1:0][GRID-1:0] grid_t;  // [row][column]

  // One-hot select of the table entry at signed position p. A neighbour
  // past the grid selects nothing and reads zero. It lies outside the
  // search as well, so its value is never used.
  function automatic logic [GRID-1:0] hot(input near_t p);
    logic [GRID-1:0] select;
    for (int index = 0; index < GRID; index++) begin
      select[index] = (p == near_t'(index - int'(MAX_COARSE)));
    end
    return select;
  endfunction

  grid_t [1:0] sad_table;

  assign sad_table = i_table;

  // ===========================================================================
  // Pipeline valids
  // ===========================================================================

  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_start};
    end
  end

  // ===========================================================================
  // Stage 1: winner, bank and decoded read selects
  // ===========================================================================

  logic  read_bank_r;
  step_t best_x_r;
  step_t best_y_r;
  step_t steps_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      read_bank_r <= i_bank;
      best_x_r    <= i_best_x;
      best_y_r    <= i_best_y;
      steps_r     <= step_t'(i_steps);
    end
  end

  // The table read is decoded here into one-hot selects, with a copy of the
  // winner row select per column and of the winner column select per bank
  // row, so the winner position stays off the wide read of stage 2. The
  // selects load every cycle to keep i_start off some 400 enables, because
  // stage 2 uses them only in the cycle after i_start.
  logic [     1:0][GRID-1:0][GRID-1:0] row_hot_r;  // [bank][row] copy per column
  logic [     1:0][GRID-1:0][GRID-1:0] column_hot_r;  // [bank][row] copy of columns
  logic [GRID-1:0]                     centre_column_hot_r;
  logic [GRID-1:0]                     minus_column_hot_r;
  logic [GRID-1:0]                     plus_column_hot_r;
  logic [     1:0][GRID-1:0]           minus_row_hot_r;  // [bank][row]
  logic [     1:0][GRID-1:0]           plus_row_hot_r;  // [bank][row]

  always_ff @(posedge i_clk) begin
    logic [GRID-1:0] row;
    logic [GRID-1:0] column;
    logic [GRID-1:0] minus_row;
    logic [GRID-1:0] plus_row;
    row       = hot(near_t'(i_best_y));
    column    = hot(near_t'(i_best_x));
    minus_row = hot(near_t'(i_best_y) - near_t'(1));
    plus_row  = hot(near_t'(i_best_y) + near_t'(1));
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < GRID; index++) begin
        row_hot_r[bank][index]       <= {GRID{row[index] && (i_bank == 1'(bank))}};
        column_hot_r[bank][index]    <= column;
        minus_row_hot_r[bank][index] <= minus_row[index] && (i_bank == 1'(bank));
        plus_row_hot_r[bank][index]  <= plus_row[index] && (i_bank == 1'(bank));
      end
    end
    centre_column_hot_r <= column;
    minus_column_hot_r  <= hot(near_t'(i_best_x) - near_t'(1));
    plus_column_hot_r   <= hot(near_t'(i_best_x) + near_t'(1));
  end

  // ===========================================================================
  // Stage 2: winner and neighbour SADs
  // ===========================================================================

  // winner row and winner column of the read bank
  plain_t [GRID-1:0]           winner_row;
  plain_t [     1:0][GRID-1:0] winner_column;

  always_comb begin
    for (int column = 0; column < GRID; column++) begin
      winner_row[column] = '0;
      for (int bank = 0; bank < 2; bank++) begin
        for (int row = 0; row < GRID; row++) begin
          winner_row[column] |= sad_table[bank][row][column] &
                                {PLAIN_W{row_hot_r[bank][row][column]}};
        end
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < GRID; row++) begin
        winner_column[bank][row] = '0;
        for (int column = 0; column < GRID; column++) begin
          winner_column[bank][row] |= sad_table[bank][row][column] &
                                      {PLAIN_W{column_hot_r[bank][row][column]}};
        end
      end
    end
  end

  // per axis, index 0 for x and 1 for y
  plain_t       centre_s2_r;
  plain_t [1:0] minus_s2_r;
  plain_t [1:0] plus_s2_r;
  logic   [1:0] inside_s2_r;

  always_ff @(posedge i_clk) begin
    near_t  x;
    near_t  y;
    near_t  limit;
    plain_t centre;
    plain_t minus_x;
    plain_t plus_x;
    plain_t minus_y;
    plain_t plus_y;
    x       = near_t'(best_x_r);
    y       = near_t'(best_y_r);
    limit   = near_t'(steps_r);
    centre  = '0;
    minus_x = '0;
    plus_x  = '0;
    minus_y = '0;
    plus_y  = '0;
    for (int column = 0; column < GRID; column++) begin
      centre |= winner_row[column] & {PLAIN_W{centre_column_hot_r[column]}};
      minus_x |= winner_row[column] & {PLAIN_W{minus_column_hot_r[column]}};
      plus_x |= winner_row[column] & {PLAIN_W{plus_column_hot_r[column]}};
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < GRID; row++) begin
        minus_y |= winner_column[bank][row] & {PLAIN_W{minus_row_hot_r[bank][row]}};
        plus_y |= winner_column[bank][row] & {PLAIN_W{plus_row_hot_r[bank][row]}};
      end
    end
    centre_s2_r    <= centre;
    minus_s2_r[0]  <= minus_x;
    plus_s2_r[0]   <= plus_x;
    minus_s2_r[1]  <= minus_y;
    plus_s2_r[1]   <= plus_y;
    inside_s2_r[0] <= (x > -limit) && (x < limit);
    inside_s2_r[1] <= (y > -limit) && (y < limit);
  end

  // ===========================================================================
  // Stage 3: rises from the winner
  // ===========================================================================

  rise_t [1:0] minus_rise_s3_r;
  rise_t [1:0] plus_rise_s3_r;
  logic  [1:0] inside_s3_r;

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < 2; axis++) begin
      minus_rise_s3_r[axis] <= rise_t'(minus_s2_r[axis]) - rise_t'(centre_s2_r);
      plus_rise_s3_r[axis]  <= rise_t'(plus_s2_r[axis]) - rise_t'(centre_s2_r);
    end
    inside_s3_r <= inside_s2_r;
  end

  // ===========================================================================
  // Stage 4: denominator and difference
  // ===========================================================================

  // Both rises are non-negative wherever the offset can be non-zero, so
  // they are added and compared as unsigned values.
  logic  [1:0]            usable_s4_r;
  logic  [1:0]            toward_plus_s4_r;
  logic  [1:0][DEN_W-1:0] den_s4_r;
  rise_t [1:0]            gap_s4_r;  // n = |S- - S+|

  always_ff @(posedge i_clk) begin
    rise_t forward;
    rise_t backward;
    for (int axis = 0; axis < 2; axis++) begin
      forward  = minus_rise_s3_r[axis] - plus_rise_s3_r[axis];
      backward = plus_rise_s3_r[axis] - minus_rise_s3_r[axis];
      usable_s4_r[axis] <= inside_s3_r[axis] && (minus_rise_s3_r[axis] >= 0) &&
                           (plus_rise_s3_r[axis] >= 0);
      toward_plus_s4_r[axis] <= (forward > 0);
      gap_s4_r[axis] <= (forward < 0) ? backward : forward;
      den_s4_r[axis] <= DEN_W'(minus_rise_s3_r[axis]) + DEN_W'(plus_rise_s3_r[axis]);
    end
  end

  // ===========================================================================
  // Stage 5: 4n and 3 x den
  // ===========================================================================

  logic [1:0]            usable_s5_r;
  logic [1:0]            toward_plus_s5_r;
  logic [1:0]            den_positive_s5_r;
  logic [1:0][CMP_W-1:0] den_s5_r;
  logic [1:0][CMP_W-1:0] triple_den_s5_r;
  logic [1:0][CMP_W-1:0] quad_gap_s5_r;

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < 2; axis++) begin
      usable_s5_r[axis]       <= usable_s4_r[axis];
      toward_plus_s5_r[axis]  <= toward_plus_s4_r[axis];
      den_positive_s5_r[axis] <= (den_s4_r[axis] != '0);
      den_s5_r[axis]          <= CMP_W'(den_s4_r[axis]);
      triple_den_s5_r[axis]   <= CMP_W'(den_s4_r[axis]) + (CMP_W'(den_s4_r[axis]) << 1);
      quad_gap_s5_r[axis]     <= CMP_W'(gap_s4_r[axis]) << 2;
    end
  end

  // ===========================================================================
  // Stage 6: rounded offset
  // ===========================================================================

  // |o| is 0 while 4n <= den, 1 while 4n <= 3 x den and 2 above, which
  // rounds 2n / den to the nearest integer with ties toward zero.
  offset_t [1:0] offset_s6_r;

  always_ff @(posedge i_clk) begin
    offset_t magnitude;
    for (int axis = 0; axis < 2; axis++) begin
      if (quad_gap_s5_r[axis] > triple_den_s5_r[axis]) begin
        magnitude = offset_t'(2);
      end else if (quad_gap_s5_r[axis] > den_s5_r[axis]) begin
        magnitude = offset_t'(1);
      end else begin
        magnitude = offset_t'(0);
      end
      if (!usable_s5_r[axis] || !den_positive_s5_r[axis]) begin
        offset_s6_r[axis] <= '0;
      end else if (toward_plus_s5_r[axis]) begin
        offset_s6_r[axis] <= magnitude;
      end else begin
        offset_s6_r[axis] <= -magnitude;
      end
    end
  end

  assign o_valid    = valid_r[STAGES-1];
  assign o_offset_x = offset_s6_r[0];
  assign o_offset_y = offset_s6_r[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Expected offsets from the three SADs read in stage 2, worked out as the
  // integer nearest to 2n / den with the smaller one taking a tie.
  function automatic int expected_offset(input plain_t centre, input plain_t minus,
                                         input plain_t plus, input logic in_search);
    longint den;
    longint twice_gap;
    longint error;
    longint best_error;
    int     magnitude;
    den = longint'(minus) + longint'(plus) - 2 * longint'(centre);
    twice_gap = 2 * ((minus > plus) ? longint'(minus) - longint'(plus) : longint'(plus) - longint'(minus));
    if (!in_search || (centre > minus) || (centre > plus) || (den <= 0)) begin
      return 0;
    end
    magnitude  = 0;
    best_error = twice_gap;
    for (int m = 1; m <= 2; m++) begin
      error = twice_gap - longint'(m) * den;
      if (error < 0) begin
        error = -error;
      end
      if (error < best_error) begin
        best_error = error;
        magnitude  = m;
      end
    end
    return (minus > plus) ? magnitude : -magnitude;
  endfunction

  int expected_s2[2];
  int expected_r[STAGES-3:0][2];

  always_comb begin
    for (int axis = 0; axis < 2; axis++) begin
      expected_s2[axis] =
          expected_offset(centre_s2_r, minus_s2_r[axis], plus_s2_r[axis], inside_s2_r[axis]);
    end
  end

  always_ff @(posedge i_clk) begin
    expected_r[0] <= expected_s2;
    for (int stage = 1; stage < STAGES - 2; stage++) begin
      expected_r[stage] <= expected_r[stage-1];
    end
  end

  // winner read against the binary position
  logic   selects_one_hot;
  plain_t centre_expected_r;

  always_comb begin
    logic [1:0][GRID-1:0] winner_rows;
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < GRID; row++) begin
        winner_rows[bank][row] = row_hot_r[bank][row][0];
      end
    end
    selects_one_hot = $onehot(winner_rows) && (winner_rows[!read_bank_r] == '0) &&
        $onehot(centre_column_hot_r) && $onehot(column_hot_r[read_bank_r][0]);
  end

  always_ff @(posedge i_clk) begin
    centre_expected_r <= sad_table[read_bank_r][INDEX_W'(best_y_r + step_t'(MAX_COARSE))]
                                    [INDEX_W'(best_x_r + step_t'(MAX_COARSE))];
  end

  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_offset_x >= -offset_t'(2)) && (o_offset_x <= offset_t'(2)) &&
                (o_offset_y >= -offset_t'(2)) && (o_offset_y <= offset_t'(2)));
  a_offset_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (int'(o_offset_x) == expected_r[STAGES-3][0]) &&
                (int'(o_offset_y) == expected_r[STAGES-3][1]));
  a_winner_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[0] |-> (best_x_r >= -steps_r) && (best_x_r <= steps_r) &&
                   (best_y_r >= -steps_r) && (best_y_r <= steps_r));
  a_select_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> selects_one_hot);
  a_centre_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] && !$isunknown(
      centre_expected_r
  ) |-> centre_s2_r == centre_expected_r);
  a_one_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> valid_r == '0);
`endif

endmodule
