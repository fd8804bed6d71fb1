// =============================================================================
// vtnr_dma_arb_props.sv : properties of the round-robin arbiter
// =============================================================================

module vtnr_dma_arb_props #(
    parameter  int unsigned N    = 4,
    localparam int unsigned ID_W = (N > 1) ? $clog2(N) : 1
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_take
);

  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic            o_valid;
  logic [   N-1:0] o_grant;
  logic [ID_W-1:0] o_grant_id;

  vtnr_dma_arb #(
      .N(N)
  ) u_arb (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (i_req),
      .i_take    (i_take),
      .o_valid   (o_valid),
      .o_grant   (o_grant),
      .o_grant_id(o_grant_id)
  );

  // ===========================================================================
  // Takes lost by each waiting requester
  // ===========================================================================

  logic                     take;
  logic [N-1:0][WAIT_W-1:0] wait_r;
  logic [N-1:0]             wait_ok;
  logic                     grant_single;
  logic                     grant_asked;
  logic                     grant_named;

  assign take = i_take && o_valid;

  // the count restarts whenever a requester drops its request
  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_req[i] || (take && o_grant[i])) begin
        wait_r[i] <= '0;
      end else if (take && wait_r[i] != '1) begin
        wait_r[i] <= wait_r[i] + 1'b1;
      end
    end
    assign wait_ok[i] = (32'(wait_r[i]) < N);
  end

  assign grant_single = o_valid ? (o_grant != '0 && (o_grant & (o_grant - 1'b1)) == '0) :
      (o_grant == '0);
  assign grant_asked = (o_grant & ~i_req) == '0;
  assign grant_named = !o_valid || (32'(o_grant_id) < N && o_grant[o_grant_id]);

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
      f_valid_any : assert (o_valid == (|i_req));
      f_grant_single : assert (grant_single);
      f_grant_asked : assert (grant_asked);
      f_grant_named : assert (grant_named);
      f_wait_bound : assert (&wait_ok);

      c_longest_wait : cover (take && o_grant[0] && 32'(wait_r[0]) == N - 1);
    end
  end
`else

  // ===========================================================================
  // Simulation form
  // ===========================================================================

  int unsigned failures = 0;
  int unsigned longest_wait = 0;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (i_rst_n && 32'(wait_r[i]) > longest_wait) begin
        longest_wait <= 32'(wait_r[i]);
      end
    end
  end

  a_valid_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (|i_req))
  else fail("o_valid differs from any request");

  a_grant_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot(o_grant))
  else fail($sformatf("grant %b is not one-hot", o_grant));

  a_grant_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> o_grant == '0)
  else fail($sformatf("grant %b without a request", o_grant));

  a_grant_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_asked)
  else fail($sformatf("grant %b to a requester not asking (%b)", o_grant, i_req));

  a_grant_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_named)
  else fail($sformatf("grant id %0d against grant %b", o_grant_id, o_grant));

  for (genvar i = 0; i < N; i++) begin : g_wait_assert
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_ok[i])
    else fail($sformatf("requester %0d passed over %0d times", i, wait_r[i]));
  end

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("ERROR arb n %0d time %0t: %s", N, $time, what);
    end
  endfunction
`endif

endmodule
