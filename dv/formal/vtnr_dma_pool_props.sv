// =============================================================================
// vtnr_dma_pool_props.sv : properties of the outstanding burst pool
// =============================================================================

// The proof picks its pool with a macro because array parameters cannot be set
// from the proof script. POOL_WRITE is the write DMA pool, POOL_READ the read
// DMA pool, and the default is a small uneven pool.
module vtnr_dma_pool_props #(
`ifdef POOL_WRITE
    parameter  int unsigned N          = 3,
    parameter  int unsigned TOTAL      = 16,
    parameter  int unsigned RESERVE[N] = '{default: 2},
    parameter  int unsigned CAP    [N] = '{default: 8},
`elsif POOL_READ
    parameter  int unsigned N          = 6,
    parameter  int unsigned TOTAL      = 32,
    parameter  int unsigned RESERVE[N] = '{default: 2},
    parameter  int unsigned CAP    [N] = '{default: 16},
`else
    parameter  int unsigned N          = 3,
    parameter  int unsigned TOTAL      = 5,
    parameter  int unsigned RESERVE[N] = '{1, 0, 2},
    parameter  int unsigned CAP    [N] = '{3, 2, 4},
`endif
    localparam int unsigned ID_W       = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned COUNT_W    = $clog2(TOTAL + 1)
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_issue,
    input logic [ID_W-1:0] i_issue_id,
    input logic            i_done,
    input logic [ID_W-1:0] i_done_id
);

  // one spare bit, so a count that wraps in the pool differs from the model
  localparam int unsigned MODEL_W = COUNT_W + 1;
  localparam int unsigned SUM_W = MODEL_W + ID_W + 1;

  logic [N-1:0]              o_allow;
  logic [N-1:0][COUNT_W-1:0] o_count;

  vtnr_dma_pool #(
      .N      (N),
      .TOTAL  (TOTAL),
      .RESERVE(RESERVE),
      .CAP    (CAP)
  ) u_pool (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_issue   (i_issue),
      .i_issue_id(i_issue_id),
      .i_done    (i_done),
      .i_done_id (i_done_id),
      .o_allow   (o_allow),
      .o_count   (o_count)
  );

  // ===========================================================================
  // Reference counts
  // ===========================================================================

  localparam int unsigned SHARED = TOTAL - reserve_sum();

  logic [N-1:0][MODEL_W-1:0] model_count_r;
  logic [N-1:0]              count_match;
  logic [N-1:0]              within_cap;
  logic [N-1:0]              allow_rule;
  logic                      within_pool;
  logic                      issue_legal;
  logic                      done_legal;

  function automatic int unsigned reserve_sum();
    int unsigned sum;
    sum = 0;
    for (int i = 0; i < N; i++) begin
      sum += RESERVE[i];
    end
    return sum;
  endfunction

  // sums kept narrow, which the induction needs at the read pool size
  function automatic logic [SUM_W-1:0] count_sum(input logic [N-1:0][MODEL_W-1:0] counts);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < N; i++) begin
      sum += SUM_W'(counts[i]);
    end
    return sum;
  endfunction

  function automatic logic [SUM_W-1:0] above_sum(input logic [N-1:0][MODEL_W-1:0] counts);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < N; i++) begin
      if (32'(counts[i]) > RESERVE[i]) begin
        sum += SUM_W'(counts[i]) - SUM_W'(RESERVE[i]);
      end
    end
    return sum;
  endfunction

  for (genvar i = 0; i < N; i++) begin : g_model
    logic up;
    logic down;

    assign up   = i_issue && (32'(i_issue_id) == i);
    assign down = i_done && (32'(i_done_id) == i);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        model_count_r[i] <= '0;
      end else begin
        model_count_r[i] <= model_count_r[i] + MODEL_W'(up) - MODEL_W'(down);
      end
    end

    // a requester at its reserve may still use a free shared entry
    assign count_match[i] = (MODEL_W'(o_count[i]) == model_count_r[i]);
    assign within_cap[i] = (32'(model_count_r[i]) <= CAP[i]);
    assign allow_rule[i] = o_allow[i] == ((32'(model_count_r[i]) < CAP[i]) &&
        (32'(model_count_r[i]) < RESERVE[i] || above_sum(
        model_count_r
    ) < SUM_W'(SHARED)));
  end

  assign within_pool = (count_sum(model_count_r) <= SUM_W'(TOTAL));
  assign issue_legal = !i_issue || (32'(i_issue_id) < N && o_allow[i_issue_id]);
  assign done_legal  = !i_done || (32'(i_done_id) < N && model_count_r[i_done_id] != '0);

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
    if (i_rst_n) begin
      assume (issue_legal);
      assume (done_legal);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      f_count_match : assert (&count_match);
      f_within_cap : assert (&within_cap);
      f_within_pool : assert (within_pool);
      f_allow_rule : assert (&allow_rule);

      // induction helpers
      h_shared_count : assert (SUM_W'(u_pool.shared_r) == above_sum(model_count_r));
      h_shared_bound : assert (32'(u_pool.shared_r) <= SHARED);

      c_pool_full : cover (count_sum(model_count_r) == SUM_W'(TOTAL) && o_allow == '0);
    end
  end
`else

  // ===========================================================================
  // Simulation form
  // ===========================================================================

  int unsigned failures = 0;
  int unsigned full_cycles = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && count_sum(model_count_r) == SUM_W'(TOTAL)) begin
      full_cycles <= full_cycles + 1;
    end
  end

  m_issue_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_legal)
  else fail("testbench issued without an allow");

  m_done_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_legal)
  else fail("testbench retired a burst that was not outstanding");

  for (genvar i = 0; i < N; i++) begin : g_assert
    a_count_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_match[i])
    else fail($sformatf("count %0d is %0d, expected %0d", i, o_count[i], model_count_r[i]));

    a_within_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) within_cap[i])
    else fail($sformatf("count %0d above its cap of %0d", i, CAP[i]));

    a_allow_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) allow_rule[i])
    else fail($sformatf("allow %0d is %0b with counts %p", i, o_allow[i], model_count_r));
  end

  a_within_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) within_pool)
  else fail("outstanding bursts exceed the pool");

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("ERROR pool total %0d time %0t: %s", TOTAL, $time, what);
    end
  endfunction
`endif

endmodule
