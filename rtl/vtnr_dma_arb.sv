// =============================================================================
// vtnr_dma_arb.sv : round-robin arbiter
// =============================================================================

module vtnr_dma_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned ID_W = (N > 1) ? $clog2(N) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [   N-1:0] i_req,
    input  logic            i_take,
    output logic            o_valid,
    output logic [   N-1:0] o_grant,
    output logic [ID_W-1:0] o_grant_id
);

  logic [N-1:0] after_r;  // requesters after the last winner
  logic [N-1:0] after_nxt;
  logic [N-1:0] masked;
  logic         masked_any;

  assign masked     = i_req & after_r;
  assign masked_any = |masked;
  assign o_valid    = |i_req;

  // First requester after the last winner, else the first one. Each grant bit
  // looks at the requests below it directly rather than through the grant of
  // the requester before it, because the grants also select the address and a
  // chain would pass through each of those wide selects in turn.
  function automatic logic [N-1:0] first_of(input logic [N-1:0] bits);
    logic [N-1:0] first;
    for (int i = 0; i < N; i++) begin
      first[i] = bits[i] && ((bits & N'((1 << i) - 1)) == '0);
    end
    return first;
  endfunction

  assign o_grant = masked_any ? first_of(masked) : first_of(i_req);

  always_comb begin
    o_grant_id = '0;
    for (int i = 0; i < N; i++) begin
      o_grant_id = o_grant_id | (o_grant[i] ? ID_W'(i) : '0);
    end
  end

  // requesters after the winner
  always_comb begin
    after_nxt = after_r;
    if (i_take && o_valid) begin
      for (int i = 0; i < N; i++) begin
        after_nxt[i] = (o_grant & N'((1 << i) - 1)) != '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_r <= '0;
    end else begin
      after_r <= after_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
`endif

endmodule
