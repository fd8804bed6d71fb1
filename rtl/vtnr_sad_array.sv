// =============================================================================
// vtnr_sad_array.sv : absolute-difference array with bilinear reference
// =============================================================================

module vtnr_sad_array
  import vtnr_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // one slice of a candidate, driven straight from flops
    input logic i_valid,
    input logic i_first,
    input logic i_last,
    input logic [TAG_W-1:0] i_tag,
    input logic [1:0] i_fx,
    input logic [1:0] i_fy,
    input logic [SAD_UNITS-1:0][PIXEL_W-1:0] i_cur,
    input logic [SAD_UNITS-1:0][3:0][PIXEL_W-1:0] i_ref,  // A, B, C, D per unit
    input logic signed [LEVEL_W-1:0] i_offset,  // level offset, zero with K = 1

    // candidate cost, SAD_LATENCY cycles after its last slice
    output logic             o_valid,
    output logic [TAG_W-1:0] o_tag,
    output logic [SAD_W-1:0] o_sad
);

  localparam int unsigned WEIGHT_W = 5;  // 0 to 16
  localparam int unsigned PRODUCT_W = PIXEL_W + WEIGHT_W - 1;  // 16 x 65535 fits 20 bits
  localparam int unsigned GROUPS = 8;
  localparam int unsigned GROUP_SIZE = SAD_UNITS / GROUPS;
  localparam int unsigned DIFF_W = LEVEL_W;  // |ref - cur - offset|, up to 2 x 65535
  localparam int unsigned SHIFTED_W = LEVEL_W + 1;  // cur + offset, signed
  localparam int unsigned GROUP_SUM_W = DIFF_W + $clog2(GROUP_SIZE);
  localparam int unsigned TREE_SUM_W = GROUP_SUM_W + $clog2(GROUPS);
  localparam logic [SAD_W-1:0] SAD_MAX = '1;

  typedef struct packed {
    logic             first;
    logic             last;
    logic [TAG_W-1:0] tag;
  } ctl_t;

  logic [SAD_LATENCY-1:0]                                 valid_r;
  ctl_t                                                   ctl_r      [SAD_LATENCY];

  logic [            3:0][   WEIGHT_W-1:0]                weight;
  logic [  SAD_UNITS-1:0][  SHIFTED_W-1:0]                cur_s1_r;
  logic [  SAD_UNITS-1:0][            1:0][PRODUCT_W-1:0] pair_s1_r;
  logic [  SAD_UNITS-1:0][     DIFF_W-1:0]                diff_s2_r;
  logic [     GROUPS-1:0][GROUP_SUM_W-1:0]                group_s3_r;
  logic [ TREE_SUM_W-1:0]                                 tree_s4_r;
  logic [      SAD_W-1:0]                                 acc_r;

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < SAD_LATENCY; stage++) begin
        valid_r[stage] <= 1'b0;
      end
    end else begin
      valid_r[0] <= i_valid;
      for (int stage = 1; stage < SAD_LATENCY; stage++) begin
        valid_r[stage] <= valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_r[0].first <= i_first;
    ctl_r[0].last  <= i_last;
    ctl_r[0].tag   <= i_tag;
    for (int stage = 1; stage < SAD_LATENCY; stage++) begin
      ctl_r[stage].first <= ctl_r[stage-1].first;
      ctl_r[stage].last  <= ctl_r[stage-1].last;
      ctl_r[stage].tag   <= ctl_r[stage-1].tag;
    end
  end

  // ===========================================================================
  // Stage 1: weighted samples, summed in pairs, and shifted current samples
  // ===========================================================================

  always_comb begin
    weight[0] = (WEIGHT_W'(4) - WEIGHT_W'(i_fx)) * (WEIGHT_W'(4) - WEIGHT_W'(i_fy));
    weight[1] = WEIGHT_W'(i_fx) * (WEIGHT_W'(4) - WEIGHT_W'(i_fy));
    weight[2] = (WEIGHT_W'(4) - WEIGHT_W'(i_fx)) * WEIGHT_W'(i_fy);
    weight[3] = WEIGHT_W'(i_fx) * WEIGHT_W'(i_fy);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int unit = 0; unit < SAD_UNITS; unit++) begin
        cur_s1_r[unit] <= $signed({2'b00, i_cur[unit]}) + SHIFTED_W'(i_offset);
        pair_s1_r[unit][0] <= PRODUCT_W'(i_ref[unit][0]) * PRODUCT_W'(weight[0]) +
                              PRODUCT_W'(i_ref[unit][1]) * PRODUCT_W'(weight[1]);
        pair_s1_r[unit][1] <= PRODUCT_W'(i_ref[unit][2]) * PRODUCT_W'(weight[2]) +
                              PRODUCT_W'(i_ref[unit][3]) * PRODUCT_W'(weight[3]);
      end
    end
  end

  // ===========================================================================
  // Stage 2: rounded sample and absolute difference
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    logic        [PRODUCT_W-1:0] total;
    logic signed [SHIFTED_W-1:0] sample;
    logic signed [SHIFTED_W-1:0] shifted;
    if (valid_r[0]) begin
      for (int unit = 0; unit < SAD_UNITS; unit++) begin
        total   = pair_s1_r[unit][0] + pair_s1_r[unit][1] + PRODUCT_W'(8);
        sample  = $signed({2'b00, PIXEL_W'(total >> 4)});
        shifted = $signed(cur_s1_r[unit]);
        diff_s2_r[unit] <= shifted > sample ? DIFF_W'(shifted - sample) : DIFF_W'(sample - shifted);
      end
    end
  end

  // ===========================================================================
  // Stages 3 and 4: adder tree
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    logic [GROUP_SUM_W-1:0] sum;
    if (valid_r[1]) begin
      for (int group = 0; group < GROUPS; group++) begin
        sum = '0;
        for (int unit = 0; unit < GROUP_SIZE; unit++) begin
          sum = sum + GROUP_SUM_W'(diff_s2_r[group*GROUP_SIZE+unit]);
        end
        group_s3_r[group] <= sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic [TREE_SUM_W-1:0] sum;
    if (valid_r[2]) begin
      sum = '0;
      for (int group = 0; group < GROUPS; group++) begin
        sum = sum + TREE_SUM_W'(group_s3_r[group]);
      end
      tree_s4_r <= sum;
    end
  end

  // ===========================================================================
  // Stage 5: accumulation over the slices of a candidate
  // ===========================================================================

  // Only a compensated 16x16 SAD at 16-bit depth can pass the limit.
  always_ff @(posedge i_clk) begin
    logic [SAD_W:0] total;
    if (valid_r[3]) begin
      total = (SAD_W + 1)'(ctl_r[3].first ? '0 : acc_r) + (SAD_W + 1)'(tree_s4_r);
      acc_r <= total[SAD_W] ? SAD_MAX : total[SAD_W-1:0];
    end
  end

  assign o_valid = valid_r[SAD_LATENCY-1] && ctl_r[SAD_LATENCY-1].last;
  assign o_tag   = ctl_r[SAD_LATENCY-1].tag;
  assign o_sad   = acc_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_weights_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> 32'(weight[0]) + 32'(weight[1]) + 32'(weight[2]) + 32'(weight[3]) == 16);
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (i_valid) begin
      open_r <= !i_last;
    end
  end

  a_slice_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_first == !open_r));

  localparam logic signed [LEVEL_W-1:0] LEVEL_MAX = LEVEL_W'((1 << PIXEL_W) - 1);

  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_offset >= -LEVEL_MAX) && (i_offset <= LEVEL_MAX));
`endif

endmodule
