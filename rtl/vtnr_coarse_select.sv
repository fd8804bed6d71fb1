// =============================================================================
// vtnr_coarse_select.sv : coarse prediction and penalised winner
// =============================================================================

module vtnr_coarse_select
  import vtnr_pkg::*;
#(
    localparam int unsigned STEP_W  = 4,                  // signed decimated pixels, -4 to 4
    localparam int unsigned PLAIN_W = PIXEL_W + 6,        // SAD of up to 32 samples
    localparam int unsigned PEN_W   = PENALTY_W + 9,      // PENALTY x 2^(D - 8) x N / 16
    localparam int unsigned GRID    = 2 * MAX_COARSE + 1  // 9
) (
    input logic i_clk,
    input logic i_rst_n,

    // plain SADs of the search in progress, two a cycle
    input logic        [1:0]              i_sad_valid,
    input logic signed [1:0][ STEP_W-1:0] i_sad_x,
    input logic signed [1:0][ STEP_W-1:0] i_sad_y,
    input logic        [1:0][PLAIN_W-1:0] i_sad,
    input logic                           i_sad_bank,

    // block taken by the search, its neighbours fetched from the row store
    input logic             i_take,
    input logic             i_take_bank,
    input logic [CTX_W-1:0] i_ctx,
    input logic [ BX_W-1:0] i_bx,
    input logic [ BY_W-1:0] i_by,
    input logic             i_last_column,
    input logic             i_lost,
    input logic [      2:0] i_steps,        // C, 1 to 4
    input logic [PEN_W-1:0] i_pen,

    // penalised search of a block whose SADs are in its bank, in block order
    input  logic                     i_start,
    input  logic                     i_start_bank,
    output logic                     o_done,
    output logic signed [STEP_W-1:0] o_best_x,
    output logic signed [STEP_W-1:0] o_best_y,

    // both banks, read by the sub-sample offset
    output logic [1:0][GRID-1:0][GRID-1:0][PLAIN_W-1:0] o_table  // [bank][row][column]
);

  localparam int unsigned CANDIDATES = GRID * GRID;  // 81
  localparam int unsigned LEVELS = $clog2(CANDIDATES);  // 7
  localparam int unsigned INDEX_W = $clog2(GRID);
  localparam int unsigned DIST_W = STEP_W + 1;  // 0 to 16
  localparam int unsigned TERM_W = PEN_W + 3;  // Pen x 0 to 8
  localparam int unsigned COST_W = PLAIN_W + 3;
  localparam int unsigned STORE_DEPTH = MAX_WIDTH / 8;
  localparam int unsigned STORE_W = $clog2(STORE_DEPTH);
  localparam int unsigned STAGES = 5 + LEVELS;  // i_start to o_done

  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [STEP_W:0] delta_t;
  typedef logic [TERM_W-1:0] term_t;

  typedef struct packed {
    step_t y;
    step_t x;
  } vector_t;

  typedef struct packed {
    logic              valid;
    logic [COST_W-1:0] cost;
    logic [DIST_W-1:0] size;   // |x| + |y|
    step_t             x;
    step_t             y;
  } node_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [BX_W-1:0]  bx;
    logic [BY_W-1:0]  by;
    logic             last_column;
    logic             lost;
    logic             above_previous;
    logic             right_previous;
    step_t            steps;
    logic [PEN_W-1:0] pen;
  } block_t;

  // Tree levels are packed one after another in a single array.
  function automatic int unsigned level_size(input int unsigned level);
    return (CANDIDATES + (1 << level) - 1) >> level;
  endfunction

  function automatic int unsigned level_base(input int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned l = 0; l < level; l++) base += level_size(l);
    return base;
  endfunction

  localparam int unsigned NODES = level_base(LEVELS + 1);

  function automatic step_t median(input step_t a, input step_t b, input step_t c);
    step_t low;
    step_t high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    if (c < low) return low;
    if (c > high) return high;
    return c;
  endfunction

  function automatic logic [GRID-1:0] distance_hot(input int position, input step_t predicted);
    delta_t delta;
    delta = delta_t'(position - int'(MAX_COARSE)) - delta_t'(predicted);
    if (delta < 0) delta = -delta;
    return GRID'(1) << delta;
  endfunction

  // An earlier candidate keeps its place on a full tie, which gives the
  // raster-order rule without comparing positions.
  function automatic node_t pick(input node_t early, input node_t late);
    if (!late.valid) return early;
    if (!early.valid) return late;
    return ({late.cost, late.size} < {early.cost, early.size}) ? late : early;
  endfunction

  // ===========================================================================
  // SAD table
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    logic [INDEX_W-1:0] row;
    logic [INDEX_W-1:0] column;
    for (int c = 0; c < 2; c++) begin
      row    = INDEX_W'(i_sad_y[c] + step_t'(MAX_COARSE));
      column = INDEX_W'(i_sad_x[c] + step_t'(MAX_COARSE));
      if (i_sad_valid[c]) begin
        o_table[i_sad_bank][row][column] <= i_sad[c];
      end
    end
  end

  // ===========================================================================
  // Row store
  // ===========================================================================

  // One entry per block column, read for a block as the search takes it and
  // written with its winner. An entry that the block before it still has to
  // write is taken from the winner register instead.
  block_t  [        1:0] block_r;
  vector_t [        1:0] above_r;
  vector_t [        1:0] right_r;
  logic    [   BX_W-1:0] previous_bx_r;
  logic    [   BY_W-1:0] previous_by_r;
  logic    [        1:0] fetch_r;
  logic                  fetch_bank_r;
  logic                  store_rd_en;
  logic    [STORE_W-1:0] store_rd_addr;
  vector_t               store_rd_data;
  logic                  store_wr_en;
  logic    [STORE_W-1:0] store_wr_addr;
  vector_t               last_r;
  logic                  loop_bank_r;

  assign store_rd_en   = i_take || fetch_r[0];
  assign store_rd_addr = i_take ? STORE_W'(i_bx) : STORE_W'(block_r[fetch_bank_r].bx + 1'b1);

  vtnr_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH($bits(vector_t))
  ) u_store (
      .i_clk    (i_clk),
      .i_wr_en  (store_wr_en),
      .i_wr_addr(store_wr_addr),
      .i_wr_data(last_r),
      .i_rd_en  (store_rd_en),
      .i_rd_addr(store_rd_addr),
      .o_rd_data(store_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r       <= '0;
      previous_bx_r <= '0;
      previous_by_r <= '0;
    end else begin
      fetch_r <= {fetch_r[0], i_take};
      if (i_take) begin
        previous_bx_r <= i_bx;
        previous_by_r <= i_by;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      fetch_bank_r <= i_take_bank;
      block_r[i_take_bank].ctx <= i_ctx;
      block_r[i_take_bank].bx <= i_bx;
      block_r[i_take_bank].by <= i_by;
      block_r[i_take_bank].last_column <= i_last_column;
      block_r[i_take_bank].lost <= i_lost;
      block_r[i_take_bank].steps <= step_t'(i_steps);
      block_r[i_take_bank].pen <= i_pen;
      block_r[i_take_bank].above_previous <= (previous_by_r + 1'b1 == i_by) &&
                                             (previous_bx_r == i_bx);
      block_r[i_take_bank].right_previous <= (previous_by_r + 1'b1 == i_by) &&
                                             (previous_bx_r == i_bx + 1'b1);
    end
    if (fetch_r[0]) begin
      above_r[fetch_bank_r] <= store_rd_data;
    end
    if (fetch_r[1]) begin
      right_r[fetch_bank_r] <= store_rd_data;
    end
  end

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

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      loop_bank_r <= i_start_bank;
    end
  end

  // ===========================================================================
  // Stage 1: prediction and penalty multiples
  // ===========================================================================

  block_t             block;
  vector_t            left;
  vector_t            above;
  vector_t            right;
  vector_t            predicted_r;
  term_t   [GRID-1:0] multiple_r;
  logic    [GRID-1:0] inside_r;

  always_comb begin
    block = block_r[loop_bank_r];
    above = block.above_previous ? last_r : above_r[loop_bank_r];
    right = block.right_previous ? last_r : right_r[loop_bank_r];
    left  = (block.bx == '0) ? above : last_r;
    if (block.last_column) right = above;
  end

  always_ff @(posedge i_clk) begin
    if (block.by == '0) begin
      predicted_r <= (block.bx == '0) ? vector_t'(0) : last_r;
    end else begin
      predicted_r.x <= median(left.x, above.x, right.x);
      predicted_r.y <= median(left.y, above.y, right.y);
    end
    for (int k = 0; k < GRID; k++) begin
      multiple_r[k] <= term_t'(block.pen) * term_t'(k);
      inside_r[k]   <= (k >= int'(MAX_COARSE) - int'(block.steps)) &&
                       (k <= int'(MAX_COARSE) + int'(block.steps));
    end
  end

  // ===========================================================================
  // Stage 2: distance selects
  // ===========================================================================

  logic  [GRID-1:0][GRID-1:0] column_hot_r;  // [column][distance]
  logic  [GRID-1:0][GRID-1:0] row_hot_r;  // [row][distance]
  term_t [GRID-1:0]           multiple_s2_r;
  logic  [GRID-1:0]           inside_s2_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < GRID; k++) begin
      column_hot_r[k] <= distance_hot(k, predicted_r.x);
      row_hot_r[k]    <= distance_hot(k, predicted_r.y);
    end
    multiple_s2_r <= multiple_r;
    inside_s2_r   <= inside_r;
  end

  // ===========================================================================
  // Stage 3: penalty terms per column and per row
  // ===========================================================================

  term_t [GRID-1:0] column_term_r;
  term_t [GRID-1:0] row_term_r;
  logic  [GRID-1:0] inside_s3_r;

  always_ff @(posedge i_clk) begin
    term_t column_term;
    term_t row_term;
    for (int k = 0; k < GRID; k++) begin
      column_term = '0;
      row_term    = '0;
      for (int d = 0; d < GRID; d++) begin
        column_term |= multiple_s2_r[d] & {TERM_W{column_hot_r[k][d]}};
        row_term |= multiple_s2_r[d] & {TERM_W{row_hot_r[k][d]}};
      end
      column_term_r[k] <= column_term;
      row_term_r[k]    <= row_term;
    end
    inside_s3_r <= inside_s2_r;
  end

  // ===========================================================================
  // Stage 4 and the tree: costs, then pairwise winners
  // ===========================================================================

  node_t [NODES-1:0] tree_r;

  always_ff @(posedge i_clk) begin
    int unsigned index;
    for (int row = 0; row < GRID; row++) begin
      for (int column = 0; column < GRID; column++) begin
        index = GRID * row + column;
        tree_r[index].valid <= inside_s3_r[row] && inside_s3_r[column];
        tree_r[index].cost <= COST_W'(o_table[loop_bank_r][row][column]) +
                              COST_W'(column_term_r[column]) + COST_W'(row_term_r[row]);
        tree_r[index].size <= DIST_W'((row > int'(MAX_COARSE)) ? row - int'(MAX_COARSE) :
                                                                 int'(MAX_COARSE) - row) +
                              DIST_W'((column > int'(MAX_COARSE)) ? column - int'(MAX_COARSE) :
                                                                    int'(MAX_COARSE) - column);
        tree_r[index].x <= step_t'(column - int'(MAX_COARSE));
        tree_r[index].y <= step_t'(row - int'(MAX_COARSE));
      end
    end
    for (int unsigned level = 1; level <= LEVELS; level++) begin
      for (int unsigned k = 0; k < level_size(level); k++) begin
        if (2 * k + 1 < level_size(level - 1)) begin
          tree_r[level_base(level)+k] <=
              pick(tree_r[level_base(level-1)+2*k], tree_r[level_base(level-1)+2*k+1]);
        end else begin
          tree_r[level_base(level)+k] <= tree_r[level_base(level-1)+2*k];
        end
      end
    end
  end

  // ===========================================================================
  // Winner
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // the winner's cost and size end at the tree
  node_t best;
  /* verilator lint_on UNUSEDSIGNAL */

  assign best     = tree_r[NODES-1];
  assign o_done   = valid_r[STAGES-1];
  assign o_best_x = best.x;
  assign o_best_y = best.y;

  // A lost block counts as vector zero to its neighbours. Its entry is
  // written in the cycle after the winner, from the left register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r      <= '0;
      store_wr_en <= 1'b0;
    end else begin
      store_wr_en <= o_done;
      if (o_done) begin
        last_r <= block.lost ? vector_t'(0) : vector_t'({best.y, best.x});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_done) begin
      store_wr_addr <= STORE_W'(block.bx);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Shadow of the row store, written with the winner and read by position.
  vector_t             shadow_vector [STORE_DEPTH];
  logic    [ BY_W-1:0] shadow_row    [STORE_DEPTH];
  logic    [CTX_W-1:0] shadow_ctx    [STORE_DEPTH];
  logic                shadow_written[STORE_DEPTH];
  vector_t             expected_r;
  logic                entries_match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < STORE_DEPTH; k++) shadow_written[k] <= 1'b0;
    end else if (o_done) begin
      shadow_vector[STORE_W'(block.bx)]  <= block.lost ? vector_t'(0) : vector_t'({best.y, best.x});
      shadow_row[STORE_W'(block.bx)]     <= block.by;
      shadow_ctx[STORE_W'(block.bx)]     <= block.ctx;
      shadow_written[STORE_W'(block.bx)] <= 1'b1;
    end
  end

  // first row: left, or zero; later rows: median with the edge rules
  always_ff @(posedge i_clk) begin
    vector_t up;
    vector_t up_right;
    vector_t west;
    up       = shadow_vector[STORE_W'(block.bx)];
    up_right = block.last_column ? up : shadow_vector[STORE_W'(block.bx+1'b1)];
    west     = (block.bx == '0) ? up : last_r;
    if (block.by == '0) begin
      expected_r <= (block.bx == '0) ? vector_t'(0) : last_r;
    end else begin
      expected_r.x <= median(west.x, up.x, up_right.x);
      expected_r.y <= median(west.y, up.y, up_right.y);
    end
  end

  // entries read for a later row were written by the row above of the same frame
  always_comb begin
    logic [STORE_W-1:0] column;
    column = STORE_W'(block.bx);
    entries_match = shadow_written[column] && (shadow_row[column] + 1'b1 == block.by) &&
                    (shadow_ctx[column] == block.ctx) && (above == shadow_vector[column]);
    if (!block.last_column) begin
      column = STORE_W'(block.bx + 1'b1);
      entries_match = entries_match && shadow_written[column] &&
                      (shadow_row[column] + 1'b1 == block.by) &&
                      (shadow_ctx[column] == block.ctx) && (right == shadow_vector[column]);
    end
  end

  a_prediction_median :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> predicted_r == expected_r);
  a_row_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[0] && (block.by != '0) |-> entries_match);
  a_prediction_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[1] |-> (predicted_r.x >= -block.steps) && (predicted_r.x <= block.steps) &&
                   (predicted_r.y >= -block.steps) && (predicted_r.y <= block.steps));
  a_winner_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> best.valid && (best.x >= -block.steps) && (best.x <= block.steps) &&
               (best.y >= -block.steps) && (best.y <= block.steps));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> valid_r == '0);
  a_take_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> fetch_r == '0);
`endif

endmodule
