// =============================================================================
// vtnr_warp_interp.sv : quarter-pixel bilinear sample, four stages
// =============================================================================

module vtnr_warp_interp
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [PIXEL_W-1:0] i_a,
    input logic [PIXEL_W-1:0] i_b,
    input logic [PIXEL_W-1:0] i_c,
    input logic [PIXEL_W-1:0] i_d,
    input logic [        1:0] i_fx,
    input logic [        1:0] i_fy,

    output logic [PIXEL_W-1:0] o_cand
);

  // The filter is separable: (4-f)a + fb = 4a + f(b-a) per axis, and the
  // weights 0 to 3 need one adder each.
  localparam int unsigned ACC_W = PIXEL_W + 6;

  typedef logic signed [ACC_W-1:0] acc_t;

  function automatic acc_t times_fraction(input acc_t value, input logic [1:0] fraction);
    acc_t product;
    case (fraction)
      2'd0:    product = '0;
      2'd1:    product = value;
      2'd2:    product = value <<< 1;
      default: product = value + (value <<< 1);
    endcase
    return product;
  endfunction

  // ===========================================================================
  // Stage 1: horizontal differences
  // ===========================================================================

  acc_t       a_r;
  acc_t       c_r;
  acc_t       top_diff_r;
  acc_t       bottom_diff_r;
  logic [1:0] fx1_r;
  logic [1:0] fy1_r;

  always_ff @(posedge i_clk) begin
    a_r           <= acc_t'(i_a);
    c_r           <= acc_t'(i_c);
    top_diff_r    <= acc_t'(i_b) - acc_t'(i_a);
    bottom_diff_r <= acc_t'(i_d) - acc_t'(i_c);
    fx1_r         <= i_fx;
    fy1_r         <= i_fy;
  end

  // ===========================================================================
  // Stage 2: horizontal sums, four times the sample
  // ===========================================================================

  acc_t       top_r;
  acc_t       bottom_r;
  logic [1:0] fy2_r;

  always_ff @(posedge i_clk) begin
    top_r    <= (a_r <<< 2) + times_fraction(top_diff_r, fx1_r);
    bottom_r <= (c_r <<< 2) + times_fraction(bottom_diff_r, fx1_r);
    fy2_r    <= fy1_r;
  end

  // ===========================================================================
  // Stage 3: vertical difference
  // ===========================================================================

  acc_t       top3_r;
  acc_t       vertical_diff_r;
  logic [1:0] fy3_r;

  always_ff @(posedge i_clk) begin
    top3_r          <= top_r;
    vertical_diff_r <= bottom_r - top_r;
    fy3_r           <= fy2_r;
  end

  // ===========================================================================
  // Stage 4: vertical sum and rounding
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // the top bits are zero by range and the low four are the rounding
  acc_t               sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PIXEL_W-1:0] cand_r;

  assign sum = (top3_r <<< 2) + times_fraction(vertical_diff_r, fy3_r) + acc_t'(8);

  always_ff @(posedge i_clk) begin
    cand_r <= sum[PIXEL_W+3:4];
  end

  assign o_cand = cand_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // direct form of the bilinear weights, delayed alongside the stages
  // An unknown sample with a zero weight leaves the staged result known but
  // turns the direct form to zero, so only samples that are all known are
  // compared.
  int unsigned       direct_r [4];
  logic        [3:0] known_r;
  logic        [2:0] filled_r;
  int unsigned       direct;
  int unsigned       fx;
  int unsigned       fy;

  assign fx = 32'(i_fx);
  assign fy = 32'(i_fy);
  assign direct = ((4 - fx) * (4 - fy) * 32'(i_a) + fx * (4 - fy) * 32'(i_b) +
                   (4 - fx) * fy * 32'(i_c) + fx * fy * 32'(i_d) + 8) >> 4;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else if (filled_r != 3'd4) begin
      filled_r <= filled_r + 1'b1;
    end
    direct_r[0] <= direct;
    known_r     <= {known_r[2:0], !$isunknown({i_a, i_b, i_c, i_d})};
    for (int i = 1; i < 4; i++) begin
      direct_r[i] <= direct_r[i-1];
    end
  end

  a_direct_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    filled_r == 3'd4 && known_r[3] |-> 32'(o_cand) == direct_r[3]);
`endif

endmodule
