// =============================================================================
// vtnr_median.sv : median or mean of up to five candidates
// =============================================================================

module vtnr_median
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // every stage moves when i_advance is high
    input  logic                             i_advance,
    input  logic                             i_valid,
    input  logic                             i_mean,        // 1: mean, 0: median
    input  logic [ PIXEL_W-1:0]              i_cur,
    input  logic [NUM_REFS-1:0][PIXEL_W-1:0] i_cand,
    input  logic [NUM_REFS-1:0]              i_cand_valid,
    output logic                             o_valid,
    output logic [ PIXEL_W-1:0]              o_median
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned SORT_LEN = NUM_REFS + 1;  // current pixel and four candidates
  localparam int unsigned INSERT_STAGES = NUM_REFS + 1;
  localparam int unsigned COUNT_W = $clog2(SORT_LEN + 1);

  // The mean floor((2S + n) / 2n) is (2S + n) x ceil(2^22 / 2n) >> 22, which
  // is exact for every sum of up to five samples. The product is formed from
  // the two halves of the reciprocal in one stage and added in the next.
  localparam int unsigned NUMER_W = MEAN_SUM_W + 1;
  localparam int unsigned RECIP_W = 22;
  localparam int unsigned RECIP_SHIFT = 22;
  localparam int unsigned HALF_RECIP_W = RECIP_W / 2;
  localparam int unsigned PART_W = NUMER_W + HALF_RECIP_W;
  localparam int unsigned PRODUCT_W = NUMER_W + RECIP_W;

  // reciprocal halves of n = 3 and n = 5, the others are powers of two
  localparam logic [HALF_RECIP_W-1:0] RECIP_3_LOW = HALF_RECIP_W'(699051 % 2048);
  localparam logic [HALF_RECIP_W-1:0] RECIP_3_HIGH = HALF_RECIP_W'(699051 / 2048);
  localparam logic [HALF_RECIP_W-1:0] RECIP_5_LOW = HALF_RECIP_W'(419431 % 2048);
  localparam logic [HALF_RECIP_W-1:0] RECIP_5_HIGH = HALF_RECIP_W'(419431 / 2048);

  typedef logic [PIXEL_W-1:0] pixel_t;
  typedef logic [MEAN_SUM_W-1:0] sum_t;
  typedef pixel_t [SORT_LEN-1:0] sort_row_t;
  typedef pixel_t [NUM_REFS-1:0] queue_t;

  // ===========================================================================
  // Signals
  // ===========================================================================

  // sorted rows, one per insert stage
  logic      [INSERT_STAGES-1:0] valid_r;
  sort_row_t                     sorted_r        [  INSERT_STAGES];
  sort_row_t                     sorted_nxt      [  INSERT_STAGES];
  logic      [      COUNT_W-1:0] count_r         [  INSERT_STAGES];
  logic      [      COUNT_W-1:0] count_nxt       [  INSERT_STAGES];
  logic      [INSERT_STAGES-1:0] mean_r;
  sum_t                          sum_r           [  INSERT_STAGES];
  sum_t                          sum_nxt         [  INSERT_STAGES];

  // candidates still to insert, next one at index 0
  queue_t                        queue_r         [INSERT_STAGES-1];
  queue_t                        queue_nxt       [INSERT_STAGES-1];
  logic      [     NUM_REFS-1:0] queue_valid_r   [INSERT_STAGES-1];
  logic      [     NUM_REFS-1:0] queue_valid_nxt [INSERT_STAGES-1];

  // selection, numerator and reciprocal
  logic                          select_valid_r;
  logic                          select_mean_r;
  pixel_t                        select_low_r;
  pixel_t                        select_high_r;
  pixel_t                        select_low_nxt;
  pixel_t                        select_high_nxt;
  logic      [      NUMER_W-1:0] numer_r;
  logic      [     SORT_LEN-1:0] divide_r;

  // median average and partial products
  logic                          product_valid_r;
  logic                          product_mean_r;
  pixel_t                        median_r;
  logic      [       PART_W-1:0] part_low_r;
  logic      [       PART_W-1:0] part_high_r;
  logic      [       PART_W-1:0] part_low_nxt;
  logic      [       PART_W-1:0] part_high_nxt;

  // output
  logic      [    PRODUCT_W-1:0] product;
  pixel_t                        mean;
  logic                          out_valid_r;
  pixel_t                        out_r;

  // ===========================================================================
  // Insert step
  // ===========================================================================

  // Entries at and above count hold stale values and are never compared.
  function automatic sort_row_t insert_value(input sort_row_t sorted,
                                             input logic [COUNT_W-1:0] count, input pixel_t value);
    logic      [SORT_LEN-1:0] below;
    sort_row_t                result;

    for (int i = 0; i < SORT_LEN; i++) begin
      below[i] = (COUNT_W'(i) < count) && (sorted[i] <= value);
    end

    for (int i = 0; i < SORT_LEN; i++) begin
      if (below[i]) begin
        result[i] = sorted[i];
      end else if (i == 0) begin
        result[i] = value;
      end else if (below[i-1]) begin
        result[i] = value;
      end else begin
        result[i] = sorted[i-1];
      end
    end
    return result;
  endfunction

  // reciprocal of 2n, ceil(2^22 / 2n)
  function automatic logic [RECIP_W-1:0] reciprocal(input logic [COUNT_W-1:0] count);
    case (count)
      COUNT_W'(1): return RECIP_W'(2097152);
      COUNT_W'(2): return RECIP_W'(1048576);
      COUNT_W'(3): return RECIP_W'(699051);
      COUNT_W'(4): return RECIP_W'(524288);
      COUNT_W'(5): return RECIP_W'(419431);
      default:     return '0;
    endcase
  endfunction

  // ===========================================================================
  // Insert stages
  // ===========================================================================

  // stage 0 takes the current pixel, which is always counted
  always_comb begin
    sorted_nxt[0]      = '0;
    sorted_nxt[0][0]   = i_cur;
    count_nxt[0]       = COUNT_W'(1);
    sum_nxt[0]         = MEAN_SUM_W'(i_cur);
    queue_nxt[0]       = i_cand;
    queue_valid_nxt[0] = i_cand_valid;
  end

  for (genvar stage = 1; stage < INSERT_STAGES; stage++) begin : g_insert
    always_comb begin
      if (queue_valid_r[stage-1][0]) begin
        sorted_nxt[stage] = insert_value(sorted_r[stage-1], count_r[stage-1], queue_r[stage-1][0]);
        count_nxt[stage]  = count_r[stage-1] + 1'b1;
        sum_nxt[stage]    = sum_r[stage-1] + MEAN_SUM_W'(queue_r[stage-1][0]);
      end else begin
        sorted_nxt[stage] = sorted_r[stage-1];
        count_nxt[stage]  = count_r[stage-1];
        sum_nxt[stage]    = sum_r[stage-1];
      end
    end

    if (stage < INSERT_STAGES - 1) begin : g_queue
      always_comb begin
        queue_nxt[stage]       = {PIXEL_W'(0), queue_r[stage-1][NUM_REFS-1:1]};
        queue_valid_nxt[stage] = {1'b0, queue_valid_r[stage-1][NUM_REFS-1:1]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_advance) begin
      valid_r <= {valid_r[INSERT_STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      mean_r <= {mean_r[INSERT_STAGES-2:0], i_mean};
      for (int stage = 0; stage < INSERT_STAGES; stage++) begin
        sorted_r[stage] <= sorted_nxt[stage];
        count_r[stage]  <= count_nxt[stage];
        sum_r[stage]    <= sum_nxt[stage];
      end
      for (int stage = 0; stage < INSERT_STAGES - 1; stage++) begin
        queue_r[stage]       <= queue_nxt[stage];
        queue_valid_r[stage] <= queue_valid_nxt[stage];
      end
    end
  end

  // ===========================================================================
  // Selection by count
  // ===========================================================================

  // An odd count selects the middle value twice, so one rounded average
  // serves both cases.
  always_comb begin
    case (count_r[INSERT_STAGES-1])
      COUNT_W'(2): begin
        select_low_nxt  = sorted_r[INSERT_STAGES-1][0];
        select_high_nxt = sorted_r[INSERT_STAGES-1][1];
      end
      COUNT_W'(3): begin
        select_low_nxt  = sorted_r[INSERT_STAGES-1][1];
        select_high_nxt = sorted_r[INSERT_STAGES-1][1];
      end
      COUNT_W'(4): begin
        select_low_nxt  = sorted_r[INSERT_STAGES-1][1];
        select_high_nxt = sorted_r[INSERT_STAGES-1][2];
      end
      COUNT_W'(5): begin
        select_low_nxt  = sorted_r[INSERT_STAGES-1][2];
        select_high_nxt = sorted_r[INSERT_STAGES-1][2];
      end
      default: begin
        select_low_nxt  = sorted_r[INSERT_STAGES-1][0];
        select_high_nxt = sorted_r[INSERT_STAGES-1][0];
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r  <= 1'b0;
      product_valid_r <= 1'b0;
      out_valid_r     <= 1'b0;
    end else if (i_advance) begin
      select_valid_r  <= valid_r[INSERT_STAGES-1];
      product_valid_r <= select_valid_r;
      out_valid_r     <= product_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      select_low_r  <= select_low_nxt;
      select_high_r <= select_high_nxt;
      select_mean_r <= mean_r[INSERT_STAGES-1];
      numer_r       <= {sum_r[INSERT_STAGES-1], 1'b0} + NUMER_W'(count_r[INSERT_STAGES-1]);
      for (int n = 1; n <= SORT_LEN; n++) begin
        divide_r[n-1] <= (count_r[INSERT_STAGES-1] == COUNT_W'(n));
      end
    end
  end

  // ===========================================================================
  // Median average and mean product
  // ===========================================================================

  // The count is registered as a one-hot divisor in place of the reciprocal,
  // so each half is a choice among products by constants. A general multiply
  // by the registered reciprocal did not meet the clock.
  always_comb begin
    part_low_nxt  = '0;
    part_high_nxt = '0;
    if (divide_r[0]) begin
      part_high_nxt = PART_W'(numer_r) << 10;
    end
    if (divide_r[1]) begin
      part_high_nxt = PART_W'(numer_r) << 9;
    end
    if (divide_r[2]) begin
      part_low_nxt  = PART_W'(numer_r) * PART_W'(RECIP_3_LOW);
      part_high_nxt = PART_W'(numer_r) * PART_W'(RECIP_3_HIGH);
    end
    if (divide_r[3]) begin
      part_high_nxt = PART_W'(numer_r) << 8;
    end
    if (divide_r[4]) begin
      part_low_nxt  = PART_W'(numer_r) * PART_W'(RECIP_5_LOW);
      part_high_nxt = PART_W'(numer_r) * PART_W'(RECIP_5_HIGH);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      product_mean_r <= select_mean_r;
      median_r       <= PIXEL_W'(({1'b0, select_low_r} + {1'b0, select_high_r} + 1'b1) >> 1);
      part_low_r     <= part_low_nxt;
      part_high_r    <= part_high_nxt;
    end
  end

  assign product = PRODUCT_W'(part_low_r) + (PRODUCT_W'(part_high_r) << HALF_RECIP_W);
  assign mean    = PIXEL_W'(product >> RECIP_SHIFT);

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      out_r <= product_mean_r ? mean : median_r;
    end
  end

  assign o_valid  = out_valid_r;
  assign o_median = out_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar stage = 0; stage < INSERT_STAGES; stage++) begin : g_check
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[stage] |-> count_r[stage] >= COUNT_W'(1)
                      && count_r[stage] <= COUNT_W'(stage + 1));
  end

  a_current_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[0] |-> count_r[0] == COUNT_W'(1));

  for (genvar i = 1; i < SORT_LEN; i++) begin : g_sorted
    a_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[INSERT_STAGES-1] && COUNT_W'(i) < count_r[INSERT_STAGES-1]
      |-> sorted_r[INSERT_STAGES-1][i-1] <= sorted_r[INSERT_STAGES-1][i]);
  end

  a_final_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[INSERT_STAGES-1] |-> count_r[INSERT_STAGES-1] inside {[1 : SORT_LEN]});

  a_selection_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    select_valid_r |-> select_low_r <= select_high_r);

  // smallest and largest counted value, carried to the output
  sort_row_t               last_row;
  logic      [COUNT_W-1:0] last_count;
  pixel_t    [        2:0] low_bound_r;
  pixel_t    [        2:0] high_bound_r;
  logic      [        2:0] bound_mean_r;
  logic      [  PIXEL_W:0] output_r;
  logic                    held_r;

  assign last_row   = sorted_r[INSERT_STAGES-1];
  assign last_count = count_r[INSERT_STAGES-1];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      low_bound_r  <= {low_bound_r[1:0], last_row[0]};
      high_bound_r <= {high_bound_r[1:0], last_row[last_count-1'b1]};
      bound_mean_r <= {bound_mean_r[1:0], mean_r[INSERT_STAGES-1]};
    end
    output_r <= {o_valid, o_median};
    held_r   <= i_rst_n && !i_advance;
  end

  a_mean_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid_r && bound_mean_r[2] |-> out_r >= low_bound_r[2] && out_r <= high_bound_r[2]);

  // the one-hot divisor against the reciprocal table it replaces
  logic [RECIP_W-1:0] recip_q;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      recip_q <= reciprocal(last_count);
    end
  end

  a_divide_products :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    select_valid_r |-> part_low_nxt == PART_W'(numer_r) * PART_W'(recip_q[HALF_RECIP_W-1:0])
      && part_high_nxt == PART_W'(numer_r) * PART_W'(recip_q[RECIP_W-1:HALF_RECIP_W]));

  a_numer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    select_valid_r |-> numer_r <= NUMER_W'(2 * SORT_LEN * ((1 << PIXEL_W) - 1) + SORT_LEN));

  a_output_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held_r |-> {o_valid, o_median} == output_r);
`endif

endmodule
