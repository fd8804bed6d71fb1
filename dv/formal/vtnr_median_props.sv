// =============================================================================
// vtnr_median_props.sv : median and mean properties of the median unit
// =============================================================================

module vtnr_median_props
  import vtnr_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_advance,
    input logic                             i_valid,
    input logic                             i_mean,
    input logic [ PIXEL_W-1:0]              i_cur,
    input logic [NUM_REFS-1:0][PIXEL_W-1:0] i_cand,
    input logic [NUM_REFS-1:0]              i_cand_valid
);

  localparam int unsigned SORT_LEN = NUM_REFS + 1;
  localparam int unsigned COUNT_W = $clog2(SORT_LEN + 1);
  localparam int unsigned STAGES = NUM_REFS + 4;  // insert stages, selection, product, output
  localparam int unsigned SELECT_STAGE = NUM_REFS + 1;
  localparam int unsigned PRODUCT_STAGE = NUM_REFS + 2;
  localparam int unsigned NUMER_W = MEAN_SUM_W + 1;

  typedef logic [PIXEL_W-1:0] pixel_t;
  typedef pixel_t [SORT_LEN-1:0] row_t;

  logic                 o_valid;
  logic [  PIXEL_W-1:0] o_median;

  vtnr_median u_median (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_advance   (i_advance),
      .i_valid     (i_valid),
      .i_mean      (i_mean),
      .i_cur       (i_cur),
      .i_cand      (i_cand),
      .i_cand_valid(i_cand_valid),
      .o_valid     (o_valid),
      .o_median    (o_median)
  );

  // ===========================================================================
  // Reference sort and median
  // ===========================================================================

  // Entry 0 is the current pixel and is always counted. A counted value goes
  // to its rank, the number of counted values below it plus equal values at
  // lower entries.
  function automatic row_t rank_sort(input row_t values, input logic [SORT_LEN-1:0] counted);
    row_t                 sorted;
    logic [COUNT_W-1:0]   rank;
    sorted = '0;
    for (int i = 0; i < SORT_LEN; i++) begin
      rank = '0;
      for (int j = 0; j < SORT_LEN; j++) begin
        if (counted[j] && (values[j] < values[i] || (values[j] == values[i] && j < i))) begin
          rank = rank + 1'b1;
        end
      end
      if (counted[i]) begin
        sorted[rank] = values[i];
      end
    end
    return sorted;
  endfunction

  function automatic logic [COUNT_W-1:0] count_of(input logic [SORT_LEN-1:0] counted);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < SORT_LEN; i++) begin
      count = count + COUNT_W'(counted[i]);
    end
    return count;
  endfunction

  // lower and upper middle values, equal for an odd count
  function automatic pixel_t middle_low(input row_t sorted, input logic [COUNT_W-1:0] count);
    return sorted[(32'(count)-1)/2];
  endfunction

  function automatic pixel_t middle_high(input row_t sorted, input logic [COUNT_W-1:0] count);
    return sorted[32'(count)/2];
  endfunction

  function automatic logic [MEAN_SUM_W-1:0] sum_of(input row_t values,
                                                     input logic [SORT_LEN-1:0] counted);
    logic [MEAN_SUM_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < SORT_LEN; i++) begin
      if (counted[i]) begin
        sum = sum + MEAN_SUM_W'(values[i]);
      end
    end
    return sum;
  endfunction

  function automatic pixel_t mean_up(input pixel_t low, input pixel_t high);
    logic [PIXEL_W:0] total;
    total = {1'b0, low} + {1'b0, high} + (PIXEL_W + 1)'(1);
    return total[PIXEL_W:1];
  endfunction

  // ===========================================================================
  // Inputs carried beside the pipeline
  // ===========================================================================

  row_t                  values;
  row_t                  track_values_r [STAGES];
  logic [SORT_LEN-1:0]   track_counted_r[STAGES];
  logic [  STAGES-1:0]   track_valid_r;
  logic [  STAGES-1:0]   track_mean_r;
  logic [MEAN_SUM_W-1:0] track_sum_r    [SELECT_STAGE+1];
  row_t                  select_sorted;
  logic [ COUNT_W-1:0]   select_count;
  pixel_t                carried_median_r[PRODUCT_STAGE:STAGES-1];
  logic                  final_mean;

  row_t                  final_sorted;
  logic [ COUNT_W-1:0]   final_count;
  pixel_t                expected_low;
  pixel_t                expected_high;
  pixel_t                expected_median;
  logic                  median_match;
  logic                  valid_match;
  logic                  current_alone;

  always_comb begin
    values[0] = i_cur;
    for (int i = 0; i < NUM_REFS; i++) begin
      values[i+1] = i_cand[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_valid_r <= '0;
    end else if (i_advance) begin
      track_valid_r <= {track_valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      track_mean_r       <= {track_mean_r[STAGES-2:0], i_mean};
      track_values_r[0]  <= values;
      track_counted_r[0] <= {i_cand_valid, 1'b1};
      for (int stage = 1; stage < STAGES; stage++) begin
        track_values_r[stage]  <= track_values_r[stage-1];
        track_counted_r[stage] <= track_counted_r[stage-1];
      end

      // sum of the counted values, one entry a stage
      track_sum_r[0] <= MEAN_SUM_W'(i_cur);
      for (int stage = 1; stage < SELECT_STAGE; stage++) begin
        track_sum_r[stage] <= track_sum_r[stage-1] + (track_counted_r[stage-1][stage] ?
            MEAN_SUM_W'(track_values_r[stage-1][stage]) : '0);
      end
      track_sum_r[SELECT_STAGE] <= track_sum_r[SELECT_STAGE-1];
    end
  end

  assign final_sorted    = rank_sort(track_values_r[STAGES-1], track_counted_r[STAGES-1]);
  assign final_count     = count_of(track_counted_r[STAGES-1]);
  assign expected_low    = middle_low(final_sorted, final_count);
  assign expected_high   = middle_high(final_sorted, final_count);
  assign expected_median = mean_up(expected_low, expected_high);
  assign final_mean      = track_mean_r[STAGES-1];
  // The median is also formed at the selection stage and carried beside the
  // last two stages, which keeps the induction step off a second sort.
  assign select_sorted   = rank_sort(track_values_r[SELECT_STAGE], track_counted_r[SELECT_STAGE]);
  assign select_count    = count_of(track_counted_r[SELECT_STAGE]);

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      carried_median_r[PRODUCT_STAGE] <= mean_up(middle_low(select_sorted, select_count),
                                                 middle_high(select_sorted, select_count));
      carried_median_r[STAGES-1]      <= carried_median_r[PRODUCT_STAGE];
    end
  end

  assign median_match    = !o_valid || final_mean || (o_median == carried_median_r[STAGES-1]);
  assign valid_match     = (o_valid == track_valid_r[STAGES-1]);
  assign current_alone   = !o_valid || final_mean ||
                           (track_counted_r[STAGES-1][SORT_LEN-1:1] != '0) ||
                           (o_median == track_values_r[STAGES-1][0]);

  // ===========================================================================
  // Proof form
  // ===========================================================================

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      f_median_value : assert (median_match);
      f_median_valid : assert (valid_match);
      f_current_alone : assert (current_alone);
    end
  end

  // outputs hold while the stages are stalled
  logic               held_r = 1'b0;
  logic [PIXEL_W:0]   output_r;

  always_ff @(posedge i_clk) begin
    held_r   <= i_rst_n && !i_advance;
    output_r <= {o_valid, o_median};
  end

  always_comb begin
    if (i_rst_n) begin
      f_output_hold : assert (!held_r || {o_valid, o_median} == output_r);
    end
  end

  // induction helpers, one per insert stage
  for (genvar stage = 0; stage <= NUM_REFS; stage++) begin : g_helpers
    logic [SORT_LEN-1:0] prefix;
    row_t                prefix_sorted;
    logic [ COUNT_W-1:0] prefix_count;
    logic                sorted_match;

    assign prefix        = track_counted_r[stage] & SORT_LEN'((1 << (stage + 1)) - 1);
    assign prefix_sorted = rank_sort(track_values_r[stage], prefix);
    assign prefix_count  = count_of(prefix);

    always_comb begin
      sorted_match = 1'b1;
      for (int i = 0; i < SORT_LEN; i++) begin
        if (COUNT_W'(i) < prefix_count && u_median.sorted_r[stage][i] != prefix_sorted[i]) begin
          sorted_match = 1'b0;
        end
      end
    end

    always_comb begin
      if (i_rst_n) begin
        h_valid : assert (u_median.valid_r[stage] == track_valid_r[stage]);
        if (track_valid_r[stage]) begin
          h_count : assert (u_median.count_r[stage] == prefix_count);
          h_sorted : assert (sorted_match);
          h_sum : assert (u_median.sum_r[stage] == track_sum_r[stage]);
          h_mode : assert (u_median.mean_r[stage] == track_mean_r[stage]);
        end
      end
    end

    for (genvar j = 0; j < NUM_REFS - stage; j++) begin : g_queue
      always_comb begin
        if (i_rst_n && track_valid_r[stage]) begin
          h_queue : assert (u_median.queue_r[stage][j] == track_values_r[stage][j+stage+1]);
          h_queue_valid :
          assert (u_median.queue_valid_r[stage][j] == track_counted_r[stage][j+stage+1]);
        end
      end
    end
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_counted
    always_comb begin
      if (i_rst_n && track_valid_r[stage]) begin
        h_current : assert (track_counted_r[stage][0]);
      end
    end
  end

  // selection and product stages
  always_comb begin
    if (i_rst_n) begin
      h_select_valid : assert (u_median.select_valid_r == track_valid_r[SELECT_STAGE]);
      h_product_valid : assert (u_median.product_valid_r == track_valid_r[PRODUCT_STAGE]);
      if (track_valid_r[SELECT_STAGE]) begin
        h_select_low : assert (u_median.select_low_r == middle_low(select_sorted, select_count));
        h_select_high : assert (u_median.select_high_r == middle_high(select_sorted, select_count));
        h_select_mode : assert (u_median.select_mean_r == track_mean_r[SELECT_STAGE]);
        f_mean_numer :
        assert (u_median.numer_r ==
                {track_sum_r[SELECT_STAGE], 1'b0} + NUMER_W'(select_count));
        f_mean_divide : assert (u_median.divide_r == SORT_LEN'(1) << (select_count - 1'b1));
      end
      if (track_valid_r[PRODUCT_STAGE]) begin
        f_product_mode : assert (u_median.product_mean_r == track_mean_r[PRODUCT_STAGE]);
        h_average : assert (u_median.median_r == carried_median_r[PRODUCT_STAGE]);
      end
    end
  end

  for (genvar stage = PRODUCT_STAGE; stage < STAGES; stage++) begin : g_alone
    always_comb begin
      if (i_rst_n && track_valid_r[stage] && track_counted_r[stage][SORT_LEN-1:1] == '0) begin
        h_carried_alone : assert (carried_median_r[stage] == track_values_r[stage][0]);
      end
    end
  end


  always_comb begin
    if (i_rst_n) begin
      c_even_count : cover (o_valid && final_count == COUNT_W'(4) && expected_low != expected_high);
      c_single : cover (o_valid && final_count == COUNT_W'(1));
      c_mean_all : cover (o_valid && final_mean && final_count == COUNT_W'(SORT_LEN) &&
                          final_sorted[0] != final_sorted[SORT_LEN-1]);
      c_mode_change : cover (o_valid && final_mean && u_median.product_valid_r &&
                             !u_median.product_mean_r);
      c_all_counted : cover (o_valid && final_count == COUNT_W'(SORT_LEN) &&
                             final_sorted[0] != final_sorted[SORT_LEN-1]);
    end
  end
`else

  // ===========================================================================
  // Simulation form
  // ===========================================================================

  int unsigned failures = 0;
  int unsigned even_medians = 0;
  int unsigned odd_medians = 0;
  int unsigned means = 0;
  int unsigned mode_changes = 0;
  pixel_t      divided_mean;
  pixel_t      lowest;
  pixel_t      highest;

  // the rounded mean by division, and the range of the counted values
  assign divided_mean = PIXEL_W'((2 * 32'(sum_of(track_values_r[STAGES-1],
                                                  track_counted_r[STAGES-1])) + 32'(final_count))
                                 / (2 * 32'(final_count)));
  assign lowest       = final_sorted[0];
  assign highest      = final_sorted[final_count-1'b1];

  always_ff @(posedge i_clk) begin
    if (i_rst_n && o_valid && i_advance) begin
      if (final_mean) begin
        means <= means + 1;
      end else if (final_count[0]) begin
        odd_medians <= odd_medians + 1;
      end else begin
        even_medians <= even_medians + 1;
      end
      if (track_valid_r[STAGES-2] && track_mean_r[STAGES-2] != final_mean) begin
        mode_changes <= mode_changes + 1;
      end
    end
  end

  a_median_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !final_mean |-> o_median == expected_median)
  else fail($sformatf("median %0d, expected %0d", o_median, expected_median));

  a_mean_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && final_mean |-> o_median == divided_mean)
  else fail($sformatf("mean %0d, expected %0d", o_median, divided_mean));

  a_mean_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && final_mean |-> o_median >= lowest && o_median <= highest)
  else fail($sformatf("mean %0d outside %0d to %0d", o_median, lowest, highest));

  a_median_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == track_valid_r[STAGES-1])
  else fail("o_valid differs from the valid inputs");

  a_current_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) current_alone)
  else fail("output without candidates differs from the current pixel");

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("ERROR median time %0t: %s", $time, what);
    end
  endfunction
`endif

endmodule
