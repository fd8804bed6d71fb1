// =============================================================================
// vtnr_median.sv : insertion-sort median of up to five candidates
// =============================================================================

module vtnr_median
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // every stage moves when i_advance is high
    input  logic                             i_advance,
    input  logic                             i_valid,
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

  typedef logic [PIXEL_W-1:0] pixel_t;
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

  // candidates still to insert, next one at index 0
  queue_t                        queue_r         [INSERT_STAGES-1];
  queue_t                        queue_nxt       [INSERT_STAGES-1];
  logic      [     NUM_REFS-1:0] queue_valid_r   [INSERT_STAGES-1];
  logic      [     NUM_REFS-1:0] queue_valid_nxt [INSERT_STAGES-1];

  // selection and average
  logic                          select_valid_r;
  pixel_t                        select_low_r;
  pixel_t                        select_high_r;
  pixel_t                        select_low_nxt;
  pixel_t                        select_high_nxt;
  logic                          median_valid_r;
  pixel_t                        median_r;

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

  // ===========================================================================
  // Insert stages
  // ===========================================================================

  // stage 0 takes the current pixel, which is always counted
  always_comb begin
    sorted_nxt[0]      = '0;
    sorted_nxt[0][0]   = i_cur;
    count_nxt[0]       = COUNT_W'(1);
    queue_nxt[0]       = i_cand;
    queue_valid_nxt[0] = i_cand_valid;
  end

  for (genvar stage = 1; stage < INSERT_STAGES; stage++) begin : g_insert
    always_comb begin
      if (queue_valid_r[stage-1][0]) begin
        sorted_nxt[stage] = insert_value(sorted_r[stage-1], count_r[stage-1], queue_r[stage-1][0]);
        count_nxt[stage]  = count_r[stage-1] + 1'b1;
      end else begin
        sorted_nxt[stage] = sorted_r[stage-1];
        count_nxt[stage]  = count_r[stage-1];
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
      for (int stage = 0; stage < INSERT_STAGES; stage++) begin
        sorted_r[stage] <= sorted_nxt[stage];
        count_r[stage]  <= count_nxt[stage];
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
      select_valid_r <= 1'b0;
      median_valid_r <= 1'b0;
    end else if (i_advance) begin
      select_valid_r <= valid_r[INSERT_STAGES-1];
      median_valid_r <= select_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      select_low_r  <= select_low_nxt;
      select_high_r <= select_high_nxt;
      median_r      <= PIXEL_W'(({1'b0, select_low_r} + {1'b0, select_high_r} + 1'b1) >> 1);
    end
  end

  assign o_valid  = median_valid_r;
  assign o_median = median_r;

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
`endif

endmodule
