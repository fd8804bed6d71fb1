// =============================================================================
// vtnr_stats.sv : per-frame statistics banks and window
// =============================================================================

module vtnr_stats
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the frame number, steering index, K, depth, block size and
    // reference flags are used.
    input ctx_t [NUM_CTX-1:0] i_ctx_table,
    /* verilator lint_on UNUSEDSIGNAL */

    // block records after the warp
    input  logic       i_rec_valid,
    output logic       o_rec_ready,
    input  block_rec_t i_rec,

    // scene-cut decision of each frame
    input logic             i_scene_cut_valid,
    input logic [CTX_W-1:0] i_scene_cut_ctx,
    input logic             i_scene_cut,

    // window read, address in the setup phase, data in the access phase
    input  logic        i_rd,
    input  logic [ 7:0] i_addr,
    output logic [31:0] o_rdata,

    // bank swap
    output logic o_ready_event
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned BINS = 64;
  localparam int unsigned BIN_W = $clog2(BINS);
  localparam int unsigned WORD_EXCL = 64;
  localparam int unsigned WORD_MEAN = 68;
  localparam int unsigned WORD_FRAME = 69;
  localparam int unsigned WORD_COUNTED = 70;
  localparam int unsigned WORD_ANGLE = 71;

  // blocks of the largest frame at 8x8
  localparam int unsigned COUNT_W = $clog2((MAX_WIDTH / 8) * (MAX_HEIGHT / 8) + 1);

  // sum of v1 over every block, plus a sign bit
  localparam int unsigned VSUM_W = COUNT_W + VEC_W;
  localparam int unsigned MAG_W = VSUM_W - 1;
  localparam int unsigned STEP_W = $clog2(MAG_W + 1);
  localparam int unsigned MEAN_W = 16;

  // ===========================================================================
  // Stage 1: record and context settings
  // ===========================================================================

  logic       s1_valid_r;
  block_rec_t s1_rec_r;
  logic       closing_r;  // frame's last record taken, bank not yet swapped
  logic       take;

  assign o_rec_ready = !closing_r;
  assign take        = i_rec_valid && o_rec_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      s1_rec_r <= i_rec;
    end
  end

  // ===========================================================================
  // Stage 2: exclusions and histogram bin
  // ===========================================================================

  logic                  s1_block16;
  depth_e                s1_depth;
  logic   [NUM_REFS-1:0] s1_avail;
  logic   [         4:0] s1_shift;
  logic   [   SAD_W-1:0] s1_scaled;
  logic                  s2_valid_r;
  logic                  s2_frame_last_r;
  logic   [   CTX_W-1:0] s2_ctx_r;
  logic   [NUM_REFS-1:0] s2_excl_r;
  logic                  s2_counted_r;
  logic   [   BIN_W-1:0] s2_bin_r;
  vec_t                  s2_vec_r;

  assign s1_block16 = i_ctx_table[s1_rec_r.ctx].cfg.block16;
  assign s1_depth   = i_ctx_table[s1_rec_r.ctx].cfg.depth;
  assign s1_avail   = i_ctx_table[s1_rec_r.ctx].ref_avail & ~s1_rec_r.failed;

  // log2(B^2) plus the depth above 8 bits
  always_comb begin
    s1_shift = s1_block16 ? 5'd8 : 5'd6;
    case (s1_depth)
      DEPTH_8:  s1_shift = s1_shift + 5'd0;
      DEPTH_10: s1_shift = s1_shift + 5'd2;
      DEPTH_12: s1_shift = s1_shift + 5'd4;
      default:  s1_shift = s1_shift + 5'd8;
    endcase
  end

  assign s1_scaled = s1_rec_r.sad >> s1_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_frame_last_r <= s1_rec_r.frame_last;
      s2_ctx_r        <= s1_rec_r.ctx;
      s2_excl_r       <= s1_avail & ~s1_rec_r.keep;
      s2_counted_r    <= s1_avail[0] && s1_rec_r.sad_valid;
      s2_bin_r        <= (s1_scaled >= SAD_W'(BINS)) ? BIN_W'(BINS - 1) : BIN_W'(s1_scaled);
      s2_vec_r        <= s1_rec_r.vec;
    end
  end

  // ===========================================================================
  // Fill bank
  // ===========================================================================

  logic        [    BINS-1:0][COUNT_W-1:0] fill_hist_r;
  logic        [NUM_REFS-1:0][COUNT_W-1:0] fill_excl_r;
  logic        [ COUNT_W-1:0]              fill_count_r;
  logic signed [  VSUM_W-1:0]              fill_sum_x_r;
  logic signed [  VSUM_W-1:0]              fill_sum_y_r;
  logic                                    fill_cut_r;
  logic        [ FRAME_W-1:0]              fill_frame_r;
  logic        [ STEER_W-1:0]              fill_steer_r;
  logic        [ANGLES_W-1:0]              fill_angles_r;
  logic        [ NUM_CTX-1:0]              cut_r;
  logic                                    accumulate;
  logic                                    swap;

  assign accumulate = s2_valid_r;

  // scene-cut flag of each context, known before the frame's last record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_r <= '0;
    end else if (i_scene_cut_valid) begin
      cut_r[i_scene_cut_ctx] <= i_scene_cut;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || swap) begin
      fill_hist_r   <= '0;
      fill_excl_r   <= '0;
      fill_count_r  <= '0;
      fill_sum_x_r  <= '0;
      fill_sum_y_r  <= '0;
      fill_cut_r    <= 1'b0;
      fill_frame_r  <= '0;
      fill_steer_r  <= '0;
      fill_angles_r <= '0;
    end else if (accumulate) begin
      for (int b = 0; b < BINS; b++) begin
        if (s2_counted_r && (s2_bin_r == BIN_W'(b))) begin
          fill_hist_r[b] <= fill_hist_r[b] + 1'b1;
        end
      end
      for (int k = 0; k < NUM_REFS; k++) begin
        if (s2_excl_r[k]) begin
          fill_excl_r[k] <= fill_excl_r[k] + 1'b1;
        end
      end
      if (s2_counted_r) begin
        fill_count_r <= fill_count_r + 1'b1;
        fill_sum_x_r <= fill_sum_x_r + VSUM_W'(s2_vec_r.x);
        fill_sum_y_r <= fill_sum_y_r + VSUM_W'(s2_vec_r.y);
      end
      if (s2_frame_last_r) begin
        fill_cut_r    <= cut_r[s2_ctx_r];
        fill_frame_r  <= i_ctx_table[s2_ctx_r].frame;
        fill_steer_r  <= i_ctx_table[s2_ctx_r].steer;
        fill_angles_r <= i_ctx_table[s2_ctx_r].cfg.angles;
      end
    end
  end

  // ===========================================================================
  // Mean divider
  // ===========================================================================

  // Restoring division of |sum| by the count, one quotient bit a cycle, for x
  // and y side by side. The sign is applied afterwards, which rounds toward
  // zero.
  logic                            div_start_r;
  logic                            div_busy_r;
  logic [ STEP_W-1:0]              div_step_r;
  logic [COUNT_W-1:0]              div_divisor_r;
  logic [        1:0]              div_neg_r;
  logic [        1:0][  MAG_W-1:0] div_quot_r;
  logic [        1:0][COUNT_W-1:0] div_rem_r;
  logic [        1:0][  MAG_W-1:0] div_mag;
  logic [        1:0][  COUNT_W:0] div_trial;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_start_r <= 1'b0;
    end else begin
      div_start_r <= accumulate && s2_frame_last_r;
    end
  end

  assign div_mag[0] = fill_sum_x_r[VSUM_W-1] ? MAG_W'(-fill_sum_x_r) : MAG_W'(fill_sum_x_r);
  assign div_mag[1] = fill_sum_y_r[VSUM_W-1] ? MAG_W'(-fill_sum_y_r) : MAG_W'(fill_sum_y_r);

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      div_trial[c] = {div_rem_r[c], div_quot_r[c][MAG_W-1]} - {1'b0, div_divisor_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_busy_r <= 1'b0;
      div_step_r <= '0;
    end else if (div_start_r) begin
      div_busy_r <= 1'b1;
      div_step_r <= STEP_W'(MAG_W);
    end else if (div_busy_r) begin
      div_step_r <= div_step_r - 1'b1;
      div_busy_r <= div_step_r != STEP_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (div_start_r) begin
      div_divisor_r <= fill_count_r;
      div_neg_r     <= {fill_sum_y_r[VSUM_W-1], fill_sum_x_r[VSUM_W-1]};
      div_quot_r    <= div_mag;
      div_rem_r     <= '0;
    end else if (div_busy_r) begin
      for (int c = 0; c < 2; c++) begin
        if (!div_trial[c][COUNT_W]) begin
          div_rem_r[c]  <= div_trial[c][COUNT_W-1:0];
          div_quot_r[c] <= {div_quot_r[c][MAG_W-2:0], 1'b1};
        end else begin
          div_rem_r[c]  <= {div_rem_r[c][COUNT_W-2:0], div_quot_r[c][MAG_W-1]};
          div_quot_r[c] <= {div_quot_r[c][MAG_W-2:0], 1'b0};
        end
      end
    end
  end

  // ===========================================================================
  // Read bank and swap
  // ===========================================================================

  logic [    BINS-1:0][COUNT_W-1:0] read_hist_r;
  logic [NUM_REFS-1:0][COUNT_W-1:0] read_excl_r;
  logic [ COUNT_W-1:0]              read_count_r;
  logic [        31:0]              read_mean_r;
  logic                             read_cut_r;
  logic [ FRAME_W-1:0]              read_frame_r;
  logic [ STEER_W-1:0]              read_steer_r;
  logic [ANGLES_W-1:0]              read_angles_r;
  logic [        31:0]              angle_word;
  logic                             event_r;

  assign swap = div_busy_r && (div_step_r == STEP_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closing_r <= 1'b0;
    end else if (take && i_rec.frame_last) begin
      closing_r <= 1'b1;
    end else if (swap) begin
      closing_r <= 1'b0;
    end
  end

  // The mean is taken from the last quotient bit as it is decided, so the
  // banks move in the same cycle as the fill bank clears. The quotient never
  // exceeds the largest vector, so 16 bits hold it.
  logic [1:0][ MAG_W-1:0] last_quot;
  logic [1:0][MEAN_W-1:0] last_mean;

  for (genvar c = 0; c < 2; c++) begin : g_last
    assign last_quot[c] = {div_quot_r[c][MAG_W-2:0], !div_trial[c][COUNT_W]};
    assign last_mean[c] = (div_divisor_r == '0) ? '0
                        : div_neg_r[c] ? MEAN_W'(-last_quot[c]) : MEAN_W'(last_quot[c]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_hist_r   <= '0;
      read_excl_r   <= '0;
      read_count_r  <= '0;
      read_mean_r   <= '0;
      read_cut_r    <= 1'b0;
      read_frame_r  <= '0;
      read_steer_r  <= '0;
      read_angles_r <= '0;
      event_r       <= 1'b0;
    end else begin
      event_r <= swap;
      if (swap) begin
        read_hist_r <= fill_hist_r;
        read_excl_r <= fill_excl_r;
        read_count_r <= fill_count_r;
        read_mean_r <= {last_mean[1], last_mean[0]};
        read_cut_r <= fill_cut_r;
        read_frame_r <= fill_frame_r;
        read_steer_r <= fill_steer_r;
        read_angles_r <= fill_angles_r;
      end
    end
  end

  assign o_ready_event = event_r;

  // ===========================================================================
  // Window read
  // ===========================================================================

  logic [31:0] word;
  logic [31:0] rdata_r;

  // frame's steering index and K, zero with one angle
  assign angle_word = (read_angles_r < ANGLES_W'(2)) ? '0 :
                      {25'd0, read_angles_r, 1'b0, read_steer_r};

  always_comb begin
    word = '0;
    if (i_addr < 8'(BINS)) begin
      word = 32'(read_hist_r[i_addr[BIN_W-1:0]]);
    end else begin
      case (32'(i_addr))
        WORD_EXCL, WORD_EXCL + 1, WORD_EXCL + 2, WORD_EXCL + 3: begin
          word = 32'(read_excl_r[i_addr[1:0]]);
        end
        WORD_MEAN:    word = read_mean_r;
        WORD_FRAME:   word = {read_frame_r, 15'd0, read_cut_r};
        WORD_COUNTED: word = 32'(read_count_r);
        WORD_ANGLE:   word = angle_word;
        default:      word = '0;
      endcase
    end
  end

  // A read takes its word in one cycle from the read bank, so it never sees
  // half of a swap.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (i_rd) begin
      rdata_r <= word;
    end
  end

  assign o_rdata = rdata_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_valid && !o_rec_ready |=> i_rec_valid && $stable(
      i_rec
  ));
  a_no_record_while_closing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (div_start_r || div_busy_r) |-> !s1_valid_r && !s2_valid_r);
  // records arrive in block order, frame after frame
  logic [BX_W-1:0] next_bx_r;
  logic [BY_W-1:0] next_by_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_bx_r <= '0;
      next_by_r <= '0;
    end else if (s1_valid_r) begin
      if (s1_rec_r.frame_last) begin
        next_bx_r <= '0;
        next_by_r <= '0;
      end else if (s1_rec_r.bx + 1'b1 == i_ctx_table[s1_rec_r.ctx].geom.blocks_x) begin
        next_bx_r <= '0;
        next_by_r <= s1_rec_r.by + 1'b1;
      end else begin
        next_bx_r <= s1_rec_r.bx + 1'b1;
      end
    end
  end

  a_block_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> s1_rec_r.bx == next_bx_r && s1_rec_r.by == next_by_r);
  a_one_division :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start_r |-> !div_busy_r);
  a_swap_after_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap |-> closing_r);
`endif

endmodule
