// =============================================================================
// vtnr_spatial_shape.sv : directional and isotropic shaping datapath
// =============================================================================

module vtnr_spatial_shape
  import vtnr_pkg::*;
  import vtnr_spatial_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the spatial filter settings of a context are used.
    input ctx_t [NUM_CTX-1:0] i_ctx_table,
    /* verilator lint_on UNUSEDSIGNAL */

    input window_t i_window,
    input sp_out_t i_out,

    // output register
    output sp_out_t o_out,
    output sample_t o_pixel
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned DIR_H = 0;  // horizontal (1, 0)
  localparam int unsigned DIR_R = 1;  // rising diagonal (1, -1)
  localparam int unsigned DIR_V = 2;  // vertical (0, 1)
  localparam int unsigned DIR_F = 3;  // falling diagonal (1, 1)
  localparam int unsigned STEPS = SP_TAPS - 1;

  localparam int unsigned STRENGTH_W = SP_WEIGHT_W;
  localparam int unsigned PROD1_W = SP_EXCESS_W + SP_GAIN_W;
  localparam int unsigned PROD2_W = SP_DIFF_W + SP_WEIGHT_W + 1;
  localparam int unsigned ACC_W = PROD2_W + 2;
  localparam int unsigned ROUND_SHIFT = 8;
  localparam int unsigned GAIN_SHIFT = 4;

  localparam logic [SP_EXCESS_W-1:0] EXCESS_MAX = SP_EXCESS_W'(SP_EXCESS_MAX);
  localparam logic [SP_WEIGHT_W-1:0] WEIGHT_ONE = SP_WEIGHT_W'(SP_WEIGHT_ONE);
  localparam logic [ACC_W-1:0] ROUND_HALF = ACC_W'(128);
  localparam logic [SP_DIRSUM_W-1:0] DIR_ROUND = SP_DIRSUM_W'(4);
  localparam logic [SP_ISO_W-1:0] ISO_ROUND = SP_ISO_W'(128);

  typedef logic [SP_ACT_W-1:0] act_t;
  typedef logic signed [SP_DIFF_W-1:0] diff_t;

  // ===========================================================================
  // Signals
  // ===========================================================================

  // directional samples of the window
  sample_t     [ SP_DIRECTIONS-1:0][    SP_TAPS-1:0] line_taps;

  // stage 1: steps and sums
  sp_out_t                                           s1_out_r;
  sample_t     [ SP_DIRECTIONS-1:0][      STEPS-1:0] s1_step_r;
  logic        [ SP_DIRECTIONS-1:0][SP_DIRSUM_W-1:0] s1_dirsum_r;
  logic        [       SP_TAPS-1:0][SP_COLSUM_W-1:0] s1_colsum_r;
  sample_t                                           s1_centre_r;

  // stage 2: activities and means
  sp_out_t                                           s2_out_r;
  act_t        [ SP_DIRECTIONS-1:0]                  s2_act_r;
  sample_t     [ SP_DIRECTIONS-1:0]                  s2_mean_r;
  sample_t                                           s2_iso_r;
  sample_t                                           s2_centre_r;
  logic        [      SP_ISO_W-1:0]                  iso_total;

  // stage 3: pairs
  sp_out_t                                           s3_out_r;
  act_t                                              s3_low_hr_r;
  act_t                                              s3_low_vf_r;
  act_t                                              s3_high_hr_r;
  act_t                                              s3_high_vf_r;
  sample_t                                           s3_mean_hr_r;
  sample_t                                           s3_mean_vf_r;
  sample_t                                           s3_iso_r;
  sample_t                                           s3_centre_r;

  // stage 4: direction and contrast
  sp_out_t                                           s4_out_r;
  act_t                                              s4_contrast_r;
  sample_t                                           s4_mean_r;
  sample_t                                           s4_iso_r;
  sample_t                                           s4_centre_r;
  logic        [SP_THRESHOLD_W-1:0]                  s4_threshold_r;
  act_t                                              act_low;
  act_t                                              act_high;

  // stage 5: excess and differences
  sp_out_t                                           s5_out_r;
  logic        [   SP_EXCESS_W-1:0]                  s5_excess_r;
  diff_t                                             s5_shape_diff_r;
  diff_t                                             s5_base_diff_r;
  sample_t                                           s5_centre_r;
  logic        [     SP_GAIN_W-1:0]                  s5_gain_r;
  logic        [        SP_ACT_W:0]                  over;

  // stage 6: excess times gain
  sp_out_t                                           s6_out_r;
  logic        [       PROD1_W-1:0]                  s6_gain_prod_r;
  diff_t                                             s6_shape_diff_r;
  diff_t                                             s6_base_diff_r;
  sample_t                                           s6_centre_r;

  // stage 7: shape difference times edge weight
  sp_out_t                                           s7_out_r;
  logic signed [       PROD2_W-1:0]                  s7_shape_prod_r;
  diff_t                                             s7_base_diff_r;
  sample_t                                           s7_centre_r;
  logic        [   SP_WEIGHT_W-1:0]                  edge_weight;

  // stage 8: shaped value less centre
  sp_out_t                                           s8_out_r;
  diff_t                                             s8_blend_diff_r;
  sample_t                                           s8_centre_r;
  logic signed [         ACC_W-1:0]                  shaped_total;

  // stage 9: difference times strength
  sp_out_t                                           s9_out_r;
  logic signed [       PROD2_W-1:0]                  s9_blend_prod_r;
  sample_t                                           s9_centre_r;
  logic        [    STRENGTH_W-1:0]                  s8_strength_r;

  // output register
  sp_out_t                                           out_r;
  sample_t                                           pixel_r;
  logic signed [         ACC_W-1:0]                  out_total;

  // ===========================================================================
  // Stage 1: directional steps, directional and column sums
  // ===========================================================================

  // window entry [i][j] is column x + i - 2, row y + j - 2
  always_comb begin
    for (int unsigned n = 0; n < SP_TAPS; n++) begin
      line_taps[DIR_H][n] = i_window[n].taps[2];
      line_taps[DIR_R][n] = i_window[n].taps[SP_TAPS-1-n];
      line_taps[DIR_V][n] = i_window[2].taps[n];
      line_taps[DIR_F][n] = i_window[n].taps[n];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < SP_DIRECTIONS; d++) begin
      for (int unsigned n = 0; n < STEPS; n++) begin
        s1_step_r[d][n] <= (line_taps[d][n+1] > line_taps[d][n]) ?
                           line_taps[d][n+1] - line_taps[d][n] :
                           line_taps[d][n] - line_taps[d][n+1];
      end
      s1_dirsum_r[d] <= SP_DIRSUM_W'(line_taps[d][0]) + SP_DIRSUM_W'(line_taps[d][4])
                      + ((SP_DIRSUM_W'(line_taps[d][1]) + SP_DIRSUM_W'(line_taps[d][2])
                      + SP_DIRSUM_W'(line_taps[d][3])) << 1) + DIR_ROUND;
    end
    for (int unsigned i = 0; i < SP_TAPS; i++) begin
      s1_colsum_r[i] <= i_window[i].sum;
    end
    s1_centre_r <= i_window[2].taps[2];
  end

  // ===========================================================================
  // Stage 2: activities, directional and isotropic means
  // ===========================================================================

  always_comb begin
    iso_total = SP_ISO_W'(s1_colsum_r[0]) + SP_ISO_W'(s1_colsum_r[4])
              + (SP_ISO_W'(s1_colsum_r[1]) << 2) + (SP_ISO_W'(s1_colsum_r[3]) << 2)
              + (SP_ISO_W'(s1_colsum_r[2]) << 2) + (SP_ISO_W'(s1_colsum_r[2]) << 1) + ISO_ROUND;
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < SP_DIRECTIONS; d++) begin
      s2_act_r[d]  <= act_t'(s1_step_r[d][0]) + act_t'(s1_step_r[d][1])
                    + act_t'(s1_step_r[d][2]) + act_t'(s1_step_r[d][3]);
      s2_mean_r[d] <= PIXEL_W'(s1_dirsum_r[d] >> 3);
    end
    s2_iso_r    <= PIXEL_W'(iso_total >> ROUND_SHIFT);
    s2_centre_r <= s1_centre_r;
  end

  // ===========================================================================
  // Stage 3: least and greatest activity of each pair
  // ===========================================================================

  // An equal activity keeps the direction listed first.
  always_ff @(posedge i_clk) begin
    if (s2_act_r[DIR_R] < s2_act_r[DIR_H]) begin
      s3_low_hr_r  <= s2_act_r[DIR_R];
      s3_high_hr_r <= s2_act_r[DIR_H];
      s3_mean_hr_r <= s2_mean_r[DIR_R];
    end else begin
      s3_low_hr_r  <= s2_act_r[DIR_H];
      s3_high_hr_r <= s2_act_r[DIR_R];
      s3_mean_hr_r <= s2_mean_r[DIR_H];
    end
    if (s2_act_r[DIR_F] < s2_act_r[DIR_V]) begin
      s3_low_vf_r  <= s2_act_r[DIR_F];
      s3_high_vf_r <= s2_act_r[DIR_V];
      s3_mean_vf_r <= s2_mean_r[DIR_F];
    end else begin
      s3_low_vf_r  <= s2_act_r[DIR_V];
      s3_high_vf_r <= s2_act_r[DIR_F];
      s3_mean_vf_r <= s2_mean_r[DIR_V];
    end
    s3_iso_r    <= s2_iso_r;
    s3_centre_r <= s2_centre_r;
  end

  // ===========================================================================
  // Stage 4: direction of least activity and contrast
  // ===========================================================================

  assign act_low  = (s3_low_vf_r < s3_low_hr_r) ? s3_low_vf_r : s3_low_hr_r;
  assign act_high = (s3_high_vf_r > s3_high_hr_r) ? s3_high_vf_r : s3_high_hr_r;

  // Each setting is copied one stage ahead of its use, so the context select
  // stays out of the subtract and the multiplies.
  always_ff @(posedge i_clk) begin
    s4_threshold_r <= i_ctx_table[s3_out_r.ctx].cfg.sp_threshold;
    s4_contrast_r  <= act_high - act_low;
    s4_mean_r      <= (s3_low_vf_r < s3_low_hr_r) ? s3_mean_vf_r : s3_mean_hr_r;
    s4_iso_r       <= s3_iso_r;
    s4_centre_r    <= s3_centre_r;
  end

  // ===========================================================================
  // Stage 5: excess over the threshold, saturated
  // ===========================================================================

  // Saturating at 4,096 is exact, because the edge weight already reaches 256
  // there for every gain above zero.
  assign over = {1'b0, s4_contrast_r} - (SP_ACT_W + 1)'(s4_threshold_r);

  always_ff @(posedge i_clk) begin
    if (over[SP_ACT_W]) begin
      s5_excess_r <= '0;
    end else if (over[SP_ACT_W-1:0] > SP_ACT_W'(EXCESS_MAX)) begin
      s5_excess_r <= EXCESS_MAX;
    end else begin
      s5_excess_r <= SP_EXCESS_W'(over);
    end
    s5_shape_diff_r <= diff_t'({1'b0, s4_mean_r}) - diff_t'({1'b0, s4_iso_r});
    s5_base_diff_r  <= diff_t'({1'b0, s4_iso_r}) - diff_t'({1'b0, s4_centre_r});
    s5_centre_r     <= s4_centre_r;
    s5_gain_r       <= i_ctx_table[s4_out_r.ctx].cfg.sp_gain;
  end

  // ===========================================================================
  // Stage 6: excess times gain
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    s6_gain_prod_r  <= PROD1_W'(s5_excess_r) * PROD1_W'(s5_gain_r);
    s6_shape_diff_r <= s5_shape_diff_r;
    s6_base_diff_r  <= s5_base_diff_r;
    s6_centre_r     <= s5_centre_r;
  end

  // ===========================================================================
  // Stage 7: directional pull times edge weight
  // ===========================================================================

  assign edge_weight = (s6_gain_prod_r >> GAIN_SHIFT) >= PROD1_W'(WEIGHT_ONE) ?
                       WEIGHT_ONE : SP_WEIGHT_W'(s6_gain_prod_r >> GAIN_SHIFT);

  always_ff @(posedge i_clk) begin
    s7_shape_prod_r <= PROD2_W'(s6_shape_diff_r) * $signed({1'b0, edge_weight});
    s7_base_diff_r  <= s6_base_diff_r;
    s7_centre_r     <= s6_centre_r;
  end

  // ===========================================================================
  // Stage 8: shaped value less the centre sample
  // ===========================================================================

  // a - q = floor(((m_i - q) x 256 + (m_d - m_i) x k + 128) / 256)
  assign shaped_total = (ACC_W'(s7_base_diff_r) <<< ROUND_SHIFT) + ACC_W'(s7_shape_prod_r)
                      + $signed(
      ROUND_HALF
  );

  always_ff @(posedge i_clk) begin
    s8_blend_diff_r <= SP_DIFF_W'(shaped_total >>> ROUND_SHIFT);
    s8_centre_r     <= s7_centre_r;
    s8_strength_r   <= i_ctx_table[s7_out_r.ctx].cfg.sp_strength;
  end

  // ===========================================================================
  // Stage 9: difference times strength
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    s9_blend_prod_r <= PROD2_W'(s8_blend_diff_r) * $signed({1'b0, s8_strength_r});
    s9_centre_r     <= s8_centre_r;
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  assign out_total = $signed(
      {{(ACC_W - PIXEL_W) {1'b0}}, s9_centre_r} << ROUND_SHIFT
  ) + ACC_W'(s9_blend_prod_r) + $signed(
      ROUND_HALF
  );

  always_ff @(posedge i_clk) begin
    pixel_r <= PIXEL_W'(out_total >>> ROUND_SHIFT);
  end

  // ===========================================================================
  // Output records
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_out_r <= '0;
      s2_out_r <= '0;
      s3_out_r <= '0;
      s4_out_r <= '0;
      s5_out_r <= '0;
      s6_out_r <= '0;
      s7_out_r <= '0;
      s8_out_r <= '0;
      s9_out_r <= '0;
      out_r    <= '0;
    end else begin
      s1_out_r <= i_out;
      s2_out_r <= s1_out_r;
      s3_out_r <= s2_out_r;
      s4_out_r <= s3_out_r;
      s5_out_r <= s4_out_r;
      s6_out_r <= s5_out_r;
      s7_out_r <= s6_out_r;
      s8_out_r <= s7_out_r;
      s9_out_r <= s8_out_r;
      out_r    <= s9_out_r;
    end
  end

  assign o_out   = out_r;
  assign o_pixel = pixel_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned STAGES = 10;

  sample_t least;
  sample_t greatest;
  sample_t least_r   [STAGES];
  sample_t greatest_r[STAGES];

  always_comb begin
    least    = i_window[0].taps[0];
    greatest = i_window[0].taps[0];
    for (int unsigned i = 0; i < SP_TAPS; i++) begin
      for (int unsigned j = 0; j < SP_TAPS; j++) begin
        if (i_window[i].taps[j] < least) least = i_window[i].taps[j];
        if (i_window[i].taps[j] > greatest) greatest = i_window[i].taps[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    least_r[0]    <= least;
    greatest_r[0] <= greatest;
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      least_r[stage]    <= least_r[stage-1];
      greatest_r[stage] <= greatest_r[stage-1];
    end
  end

  a_output_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_r.valid |-> pixel_r >= least_r[STAGES-1] && pixel_r <= greatest_r[STAGES-1]);
  a_out_total_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s9_out_r.valid |-> out_total >= 0 && (out_total >>> ROUND_SHIFT) <= ACC_W'(2 ** PIXEL_W - 1));
  a_strength_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s8_out_r.valid |-> s8_strength_r <= STRENGTH_W'(SP_WEIGHT_ONE));
  a_contrast_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_out_r.valid |-> act_high >= act_low);
`endif

endmodule
