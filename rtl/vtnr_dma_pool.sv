// =============================================================================
// vtnr_dma_pool.sv : outstanding burst pool with reserves and caps
// =============================================================================

// Every requester owns RESERVE[i] entries of the pool and shares the rest. The
// shared count holds the sum over requesters of the part of their count above
// their reserve, so a requester below its reserve never waits for the others.
module vtnr_dma_pool #(
    parameter int unsigned N = 2,
    parameter int unsigned TOTAL = 8,
    parameter int unsigned RESERVE[N] = '{default: 1},
    parameter int unsigned CAP[N] = '{default: 4},
    localparam int unsigned ID_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned COUNT_W = $clog2(TOTAL + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic            i_issue,
    input logic [ID_W-1:0] i_issue_id,
    input logic            i_done,
    input logic [ID_W-1:0] i_done_id,

    output logic [N-1:0]              o_allow,
    output logic [N-1:0][COUNT_W-1:0] o_count
);

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  function automatic int unsigned reserve_sum();
    int unsigned sum;
    sum = 0;
    for (int i = 0; i < N; i++) begin
      sum += RESERVE[i];
    end
    return sum;
  endfunction

  localparam int unsigned SHARED = TOTAL - reserve_sum();

  if (reserve_sum() > TOTAL) begin : g_reserve_check
    $fatal(1, "vtnr_dma_pool: reserves exceed the pool");
  end

  for (genvar i = 0; i < N; i++) begin : g_cap_check
    if (CAP[i] == 0 || CAP[i] > TOTAL || RESERVE[i] > CAP[i]) begin : g_bad
      $fatal(1, "vtnr_dma_pool: cap must lie between the reserve and the pool size");
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [      N-1:0][COUNT_W-1:0] count_r;
  logic [      N-1:0][COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0]              shared_r;
  logic [COUNT_W-1:0]              shared_nxt;
  logic [      N-1:0]              above_r;  // count above the reserve
  logic [      N-1:0]              at_reserve_r;  // count at or above the reserve
  logic [      N-1:0]              issue_here;
  logic [      N-1:0]              done_here;
  logic                            shared_up;
  logic                            shared_down;

  for (genvar i = 0; i < N; i++) begin : g_flags
    assign above_r[i] = count_r[i] > COUNT_W'(RESERVE[i]);
    assign at_reserve_r[i] = count_r[i] >= COUNT_W'(RESERVE[i]);
    assign o_allow[i]      = (count_r[i] < COUNT_W'(CAP[i])) &&
        (!at_reserve_r[i] || shared_r < COUNT_W'(SHARED));
  end

  assign o_count = count_r;

  // The shared count moves only when a requester's own count crosses its
  // reserve. Each requester compares the IDs itself, so no index can name a
  // requester past N.
  always_comb begin
    count_nxt   = count_r;
    shared_up   = 1'b0;
    shared_down = 1'b0;
    for (int i = 0; i < N; i++) begin
      issue_here[i] = i_issue && (i_issue_id == ID_W'(i));
      done_here[i]  = i_done && (i_done_id == ID_W'(i));
      if (issue_here[i] && !done_here[i]) begin
        count_nxt[i] = count_r[i] + 1'b1;
        shared_up    = shared_up || at_reserve_r[i];
      end
      if (done_here[i] && !issue_here[i]) begin
        count_nxt[i] = count_r[i] - 1'b1;
        shared_down  = shared_down || above_r[i];
      end
    end
    shared_nxt = shared_r + COUNT_W'(shared_up) - COUNT_W'(shared_down);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      shared_r <= '0;
    end else begin
      count_r  <= count_nxt;
      shared_r <= shared_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  function automatic int unsigned count_sum(input logic [N-1:0][COUNT_W-1:0] counts);
    int unsigned sum;
    sum = 0;
    for (int i = 0; i < N; i++) begin
      sum += 32'(counts[i]);
    end
    return sum;
  endfunction

  function automatic int unsigned above_sum(input logic [N-1:0][COUNT_W-1:0] counts);
    int unsigned sum;
    sum = 0;
    for (int i = 0; i < N; i++) begin
      if (32'(counts[i]) > RESERVE[i]) begin
        sum += 32'(counts[i]) - RESERVE[i];
      end
    end
    return sum;
  endfunction

  // repeated at run time because some simulators only warn at elaboration
  initial begin
    a_reserve_fits :
    assert (reserve_sum() <= TOTAL)
    else $fatal(1, "vtnr_dma_pool: reserves exceed the pool");
    for (int i = 0; i < N; i++) begin
      a_cap_range :
      assert (CAP[i] != 0 && CAP[i] <= TOTAL && RESERVE[i] <= CAP[i])
      else $fatal(1, "vtnr_dma_pool: cap must lie between the reserve and the pool size");
    end
  end

  a_issue_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_allow[i_issue_id]);
  a_done_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> count_r[i_done_id] != '0);
  a_within_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_sum(count_r) <= TOTAL);
  a_shared_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(shared_r) == above_sum(count_r));
  a_shared_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(shared_r) <= SHARED);

  for (genvar i = 0; i < N; i++) begin : g_cap_assert
    a_within_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r[i]) <= CAP[i]);
  end
`endif

endmodule
