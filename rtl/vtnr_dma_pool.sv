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
  // Terms from the registers
  // ===========================================================================

  // Each count and flag is formed for every move from the registers alone, so
  // the issue and done ports only select among them.
  logic [      N-1:0][COUNT_W-1:0] count_r;
  logic [      N-1:0][COUNT_W-1:0] count_inc;
  logic [      N-1:0][COUNT_W-1:0] count_dec;
  logic [COUNT_W-1:0]              shared_r;
  logic [COUNT_W-1:0]              shared_inc;
  logic [COUNT_W-1:0]              shared_dec;
  logic [      N-1:0]              above_r;  // count above the reserve
  logic [      N-1:0]              at_reserve_r;  // count at or above the reserve
  logic [      N-1:0]              room_stay;  // below the cap after each move
  logic [      N-1:0]              room_up;
  logic [      N-1:0]              room_down;
  logic [      N-1:0]              own_up;  // below the reserve after an issue
  logic                            free_stay;  // shared entry left after each move
  logic                            free_up;
  logic                            free_down;

  for (genvar i = 0; i < N; i++) begin : g_terms
    assign count_inc[i]    = count_r[i] + 1'b1;
    assign count_dec[i]    = count_r[i] - 1'b1;
    assign above_r[i]      = 32'(count_r[i]) > RESERVE[i];
    assign at_reserve_r[i] = 32'(count_r[i]) >= RESERVE[i];
    assign room_stay[i]    = 32'(count_r[i]) < CAP[i];
    assign room_up[i]      = 32'(count_r[i]) + 1 < CAP[i];
    assign room_down[i]    = 32'(count_r[i]) <= CAP[i];
    assign own_up[i]       = 32'(count_r[i]) + 1 < RESERVE[i];
  end

  assign shared_inc = shared_r + 1'b1;
  assign shared_dec = shared_r - 1'b1;
  assign free_stay  = 32'(shared_r) < SHARED;
  assign free_up    = 32'(shared_r) + 1 < SHARED;
  assign free_down  = 32'(shared_r) <= SHARED;

  // ===========================================================================
  // Outcomes of each grant
  // ===========================================================================

  // The done port settles well before the grant. Every outcome of the grant is
  // worked out under it first, so the grant itself only selects one.
  logic [N-1:0]        done_here;
  logic                done_shared;  // the retired burst held a shared entry
  logic [N-1:0]        rise_by;  // shared count moves on an issue by each requester
  logic [N-1:0]        fall_by;
  logic [N-1:0]        free_by;  // shared entry left after an issue by each requester
  logic                free_idle;
  logic [N-1:0]        hold_room;  // allow terms of a requester that does not issue
  logic [N-1:0]        hold_own;
  logic [N-1:0][N-1:0] allow_by;  // allow of each requester after an issue by each
  logic [N-1:0]        allow_idle;

  // Each requester compares the IDs itself, so no index can name a requester
  // past N.
  always_comb begin
    done_shared = 1'b0;
    for (int i = 0; i < N; i++) begin
      done_here[i] = i_done && (i_done_id == ID_W'(i));
      done_shared  = done_shared || (done_here[i] && above_r[i]);
    end
  end

  // The shared count moves only when a requester's own count crosses its
  // reserve. An issue and a done of the same requester leave every count as
  // it is.
  for (genvar i = 0; i < N; i++) begin : g_issue_by
    assign rise_by[i] = !done_here[i] && at_reserve_r[i] && !done_shared;
    assign fall_by[i] = !done_here[i] && !at_reserve_r[i] && done_shared;
    assign free_by[i] = rise_by[i] ? free_up : (fall_by[i] ? free_down : free_stay);
  end

  assign free_idle = done_shared ? free_down : free_stay;

  always_comb begin
    for (int j = 0; j < N; j++) begin
      hold_room[j]  = done_here[j] ? room_down[j] : room_stay[j];
      hold_own[j]   = done_here[j] ? !above_r[j] : !at_reserve_r[j];
      allow_idle[j] = hold_room[j] && (hold_own[j] || free_idle);
      for (int i = 0; i < N; i++) begin
        if (i != j) begin
          allow_by[j][i] = hold_room[j] && (hold_own[j] || free_by[i]);
        end else if (done_here[j]) begin
          allow_by[j][i] = room_stay[j] && (!at_reserve_r[j] || free_stay);
        end else begin
          allow_by[j][i] = room_up[j] && (own_up[j] || free_by[j]);
        end
      end
    end
  end

  // ===========================================================================
  // Grant select
  // ===========================================================================

  logic [      N-1:0]              issue_here;
  logic                            issue_none;
  logic                            shared_rise;
  logic                            shared_fall;
  logic [      N-1:0][COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0]              shared_nxt;
  logic [      N-1:0]              allow_nxt;
  logic [      N-1:0]              allow_r;

  for (genvar i = 0; i < N; i++) begin : g_issue_here
    assign issue_here[i] = i_issue && (i_issue_id == ID_W'(i));
  end

  assign issue_none  = !(|issue_here);
  assign shared_rise = |(issue_here & rise_by);
  assign shared_fall = |(issue_here & fall_by) || (issue_none && done_shared);

  always_comb begin
    if (shared_rise) begin
      shared_nxt = shared_inc;
    end else if (shared_fall) begin
      shared_nxt = shared_dec;
    end else begin
      shared_nxt = shared_r;
    end
  end

  // The allow of the next cycle is registered, so the arbiter's requests
  // start from flops.
  always_comb begin
    for (int j = 0; j < N; j++) begin
      if (issue_here[j] && !done_here[j]) begin
        count_nxt[j] = count_inc[j];
      end else if (done_here[j] && !issue_here[j]) begin
        count_nxt[j] = count_dec[j];
      end else begin
        count_nxt[j] = count_r[j];
      end
      allow_nxt[j] = |(issue_here & allow_by[j]) || (issue_none && allow_idle[j]);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  function automatic logic [N-1:0] allow_at_reset();
    logic [N-1:0] allow;
    for (int i = 0; i < N; i++) begin
      allow[i] = RESERVE[i] > 0 || SHARED > 0;
    end
    return allow;
  endfunction

  localparam logic [N-1:0] ALLOW_RESET = allow_at_reset();

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      shared_r <= '0;
      allow_r  <= ALLOW_RESET;
    end else begin
      count_r  <= count_nxt;
      shared_r <= shared_nxt;
      allow_r  <= allow_nxt;
    end
  end

  assign o_allow = allow_r;
  assign o_count = count_r;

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

  a_issue_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> 32'(i_issue_id) < N);
  a_done_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> 32'(i_done_id) < N);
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
    a_allow_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      allow_r[i] == (32'(count_r[i]) < CAP[i] &&
        (32'(count_r[i]) < RESERVE[i] || 32'(shared_r) < SHARED)));
  end
`endif

endmodule
