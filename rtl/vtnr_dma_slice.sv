// =============================================================================
// vtnr_dma_slice.sv : valid/ready register slice with skid entry
// =============================================================================

// The output comes straight from flops and the upstream ready depends only on
// the skid flag, so no combinational path crosses the slice.
module vtnr_dma_slice #(
    parameter int unsigned WIDTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,

    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             valid_r;
  logic             valid_nxt;
  logic             skid_valid_r;
  logic             skid_valid_nxt;
  logic [WIDTH-1:0] data_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             load;

  assign o_ready = !skid_valid_r;
  assign o_valid = valid_r;
  assign o_data  = data_r;
  assign load    = !valid_r || i_ready;

  always_comb begin
    valid_nxt      = valid_r;
    skid_valid_nxt = skid_valid_r;
    if (load) begin
      valid_nxt      = skid_valid_r || i_valid;
      skid_valid_nxt = 1'b0;
    end else if (i_valid && !skid_valid_r) begin
      skid_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      valid_r      <= valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  // payload, not reset
  always_ff @(posedge i_clk) begin
    if (load && skid_valid_r) begin
      data_r <= skid_data_r;
    end else if (load && i_valid) begin
      data_r <= i_data;
    end
    if (!load && i_valid && !skid_valid_r) begin
      skid_data_r <= i_data;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_skid_only_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> valid_r);
`endif

endmodule
