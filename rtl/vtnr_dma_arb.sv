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

  // first requester after the last winner, else the first one
  always_comb begin
    logic found;
    found      = 1'b0;
    o_grant    = '0;
    o_grant_id = '0;
    for (int i = 0; i < N; i++) begin
      if (!found && (masked_any ? masked[i] : i_req[i])) begin
        found      = 1'b1;
        o_grant[i] = 1'b1;
        o_grant_id = ID_W'(i);
      end
    end
  end

  always_comb begin
    after_nxt = after_r;
    if (i_take && o_valid) begin
      for (int i = 0; i < N; i++) begin
        after_nxt[i] = (i > int'(o_grant_id));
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
