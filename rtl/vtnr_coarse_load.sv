// =============================================================================
// vtnr_coarse_load.sv : block load from the current ring and band
// =============================================================================

module vtnr_coarse_load
  import vtnr_pkg::*;
#(
    localparam int unsigned ROWS    = 4 + 2 * MAX_COARSE,  // 12 window rows
    localparam int unsigned COLUMNS = 8 + 2 * MAX_COARSE,  // 16 window columns
    localparam int unsigned PEN_W  = PENALTY_W + 9
) (
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t         [  NUM_CTX-1:0] i_ctx_table,
    input slot_commit_t [NUM_SLOTS-1:0] i_slot_commit,

    // current decimated lines from the input stage, never stalled
    input logic      i_dec_valid,
    input dec_beat_t i_dec,

    // descriptors from the scheduler
    input  logic  i_desc_valid,
    output logic  o_desc_ready,
    input  desc_t i_desc,

    // decimated band of frame t-1, DMA read requester RD_DEC
    output logic                     o_rd_req_valid,
    input  logic                     i_rd_req_ready,
    output dma_rd_req_t              o_rd_req,
    input  logic                     i_rd_valid,
    input  logic        [WORD_W-1:0] i_rd_data,
    input  logic                     i_rd_last,
    input  logic                     i_rd_err,

    // loaded block, held until i_transfer
    output logic                                          o_full,
    input  logic                                          i_transfer,
    output desc_t                                         o_desc,
    output logic                                          o_has_ref,
    output logic                                          o_block16,
    output logic                                          o_lost,
    output logic                                          o_zero_mean,
    output logic  [        2:0]                           o_steps,
    output logic  [RANGE_W-1:0]                           o_range,
    output logic  [  PEN_W-1:0]                           o_pen,
    output logic  [   ROWS-1:0][COLUMNS-1:0][PIXEL_W-1:0] o_window,         // [row][column]
    output logic  [        3:0][        7:0][PIXEL_W-1:0] o_cur,            // [line][sample]
    output logic  [        7:0][        2:0]              o_column_offset,
    output logic  [        3:0][        1:0]              o_row_offset
);

  localparam int unsigned LINE_BEATS = MAX_WIDTH / (DEC_FACTOR * STRIP_PIXELS);
  localparam int unsigned LINE_BEAT_W = $clog2(LINE_BEATS);
  localparam int unsigned BAND_W = $clog2(DEC_BAND_ROWS);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned SEL_W = $clog2(2 * STRIP_PIXELS);
  localparam int unsigned DEC_POS_W = DEC_W + 2;
  localparam int unsigned IN_DEPTH = 2;

  typedef logic signed [DEC_POS_W-1:0] dec_pos_t;
  typedef logic [2*STRIP_PIXELS-1:0][PIXEL_W-1:0] pair_t;

  // Slot numbers past NUM_SLOTS select nothing, so no read passes the end.
  function automatic logic fail_from_row(input slot_commit_t [NUM_SLOTS-1:0] commits,
                                         input logic [SLOT_W-1:0] slot, input logic [BY_W-1:0] row);
    logic failed;
    failed = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot == SLOT_W'(s)) failed = commits[s].failed && (row >= commits[s].fail_row);
    end
    return failed;
  endfunction

  // 2^(D - 8) of the penalty scale
  function automatic logic [3:0] depth_shift(input depth_e depth);
    case (depth)
      DEPTH_10: return 4'd2;
      DEPTH_12: return 4'd4;
      DEPTH_16: return 4'd8;
      default:  return 4'd0;
    endcase
  endfunction

  function automatic dec_pos_t clamp(input dec_pos_t value, input dec_pos_t limit);
    if (value < 0) begin
      return '0;
    end else if (value > limit) begin
      return limit;
    end else begin
      return value;
    end
  endfunction


  // ===========================================================================
  // Descriptor input
  // ===========================================================================

  logic head_valid;
  logic head_pop;
  desc_t head;

  /* verilator lint_off UNUSEDSIGNAL */
  // flow control uses the valid and ready outputs
  logic [$clog2(IN_DEPTH + 1)-1:0] in_count;
  /* verilator lint_on UNUSEDSIGNAL */

  vtnr_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_desc_valid),
      .o_ready(o_desc_ready),
      .i_data (i_desc),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(in_count)
  );

  // ===========================================================================
  // Current ring and reference band
  // ===========================================================================

  logic  [   DEC_GROUPS-1:0] present;
  logic  [   DEC_GROUPS-1:0] release_groups;
  logic                      cur_rd_en;
  logic  [  DEC_GROUP_W-1:0] cur_rd_group;
  logic  [  LINE_BEAT_W-1:0] cur_rd_beat;
  logic  [       WORD_W-1:0] cur_rd_data;

  desc_t                     load_desc_r;
  logic                      band_start;
  logic                      band_stop;
  logic                      band_active;
  logic                      band_held;
  logic  [        CTX_W-1:0] band_ctx;
  logic  [       BAND_W-1:0] band_base;
  logic                      band_low;
  logic  [        DEC_W-1:0] low_line_r;
  logic  [          DEC_W:0] lines_ready;
  logic  [DEC_BAND_ROWS-1:0] line_failed;
  logic                      band_rd_en;
  logic  [       BAND_W-1:0] band_rd_index;
  logic  [  LINE_BEAT_W-1:0] band_rd_beat;
  logic  [       WORD_W-1:0] band_rd_data;

  vtnr_coarse_cur u_cur (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_dec_valid(i_dec_valid),
      .i_dec      (i_dec),
      .o_present  (present),
      .i_release  (release_groups),
      .i_rd_en    (cur_rd_en),
      .i_rd_group (cur_rd_group),
      .i_rd_beat  (cur_rd_beat),
      .o_rd_data  (cur_rd_data)
  );

  vtnr_coarse_band u_band (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx_table   (i_ctx_table),
      .i_slot_commit (i_slot_commit),
      .i_start       (band_start),
      .i_start_ctx   (load_desc_r.ctx),
      .o_active      (band_active),
      .i_stop        (band_stop),
      .o_held        (band_held),
      .o_ctx         (band_ctx),
      .o_base        (band_base),
      .o_lines_ready (lines_ready),
      .i_low_valid   (band_low),
      .i_low_line    (low_line_r),
      .o_line_failed (line_failed),
      .i_rd_en       (band_rd_en),
      .i_rd_index    (band_rd_index),
      .i_rd_beat     (band_rd_beat),
      .o_rd_data     (band_rd_data),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req      (o_rd_req),
      .i_rd_valid    (i_rd_valid),
      .i_rd_data     (i_rd_data),
      .i_rd_last     (i_rd_last),
      .i_rd_err      (i_rd_err)
  );

  // ===========================================================================
  // Load control
  // ===========================================================================

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_PREP,
    LOAD_PLACE,
    LOAD_WAIT,
    LOAD_READ,
    LOAD_DONE
  } load_state_e;

  load_state_e load_state_r;
  logic        buffer_full_r;
  logic        load_ready;
  logic        reads_idle;
  logic        transfer;

  assign head_pop = (load_state_r == LOAD_IDLE) && head_valid && !buffer_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_state_r <= LOAD_IDLE;
    end else begin
      case (load_state_r)
        LOAD_IDLE: begin
          if (head_pop) begin
            load_state_r <= LOAD_PREP;
          end
        end
        LOAD_PREP: load_state_r <= LOAD_PLACE;
        LOAD_PLACE: load_state_r <= LOAD_WAIT;
        LOAD_WAIT: begin
          if (load_ready) begin
            load_state_r <= LOAD_READ;
          end
        end
        LOAD_READ: begin
          if (reads_idle) begin
            load_state_r <= LOAD_DONE;
          end
        end
        default: load_state_r <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_pop) begin
      load_desc_r <= head;
    end
  end

  // ===========================================================================
  // Block geometry
  // ===========================================================================

  // Support samples and context values are registered first, and the band
  // window is placed from them in the next cycle.
  logic                                        has_ref_r;
  logic                                        block16_r;
  logic     [            2:0]                  steps_r;
  dec_pos_t                                    dec_width_max_r;
  dec_pos_t                                    dec_height_max_r;
  dec_pos_t                                    row_first_r;
  dec_pos_t [            7:0]                  support_x_r;
  dec_pos_t [            3:0]                  support_y_r;
  logic     [            3:0][DEC_GROUP_W-1:0] group_r;
  logic     [            7:0][            2:0] column_offset_r;
  logic     [            3:0][            1:0] row_offset_r;
  logic     [LINE_BEAT_W-1:0]                  cur_beat_first_r;
  logic     [LINE_BEAT_W-1:0]                  cur_beat_second_r;
  logic                                        cur_two_r;
  logic     [            7:0][      SEL_W-1:0] cur_select_r;
  dec_pos_t                                    band_first_r;
  logic     [      ROW_W-1:0]                  band_last_row_r;
  logic     [      DEC_W-1:0]                  band_last_line_r;
  logic     [LINE_BEAT_W-1:0]                  band_beat_first_r;
  logic     [LINE_BEAT_W-1:0]                  band_beat_second_r;
  logic                                        band_two_r;
  logic     [    COLUMNS-1:0][      SEL_W-1:0] band_select_r;
  logic     [     SLOT_W-1:0]                  ref_slot_r;
  logic     [    RANGE_W-1:0]                  range_r;
  logic     [      PEN_W-1:0]                  pen_r;
  logic                                        zero_mean_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_ref_r <= 1'b0;
      block16_r <= 1'b0;
    end else if (load_state_r == LOAD_PREP) begin
      has_ref_r <= i_ctx_table[load_desc_r.ctx].ref_avail[0];
      block16_r <= i_ctx_table[load_desc_r.ctx].cfg.block16;
    end
  end

  always_ff @(posedge i_clk) begin
    logic     [2:0] steps;
    dec_pos_t       width_max;
    dec_pos_t       height_max;
    dec_pos_t       x_base;
    dec_pos_t       y_base;
    if (load_state_r == LOAD_PREP) begin
      steps      = 3'((32'(i_ctx_table[load_desc_r.ctx].cfg.search_range) + 3) >> 2);
      width_max  = dec_pos_t'(i_ctx_table[load_desc_r.ctx].geom.dec_width) - dec_pos_t'(1);
      height_max = dec_pos_t'(i_ctx_table[load_desc_r.ctx].geom.dec_height) - dec_pos_t'(1);
      if (i_ctx_table[load_desc_r.ctx].cfg.block16) begin
        x_base = dec_pos_t'({load_desc_r.bx, 2'b00});
        y_base = dec_pos_t'({load_desc_r.by, 2'b00});
        row_first_r <= y_base;
      end else begin
        x_base = dec_pos_t'({load_desc_r.bx, 1'b0}) - dec_pos_t'(3);
        y_base = dec_pos_t'({load_desc_r.by, 1'b0}) - dec_pos_t'(2);
        row_first_r <= dec_pos_t'({load_desc_r.by, 1'b0});
      end
      for (int k = 0; k < 8; k++) begin
        support_x_r[k] <= clamp(x_base + dec_pos_t'(k), width_max);
      end
      for (int k = 0; k < 4; k++) begin
        support_y_r[k] <= clamp(y_base + dec_pos_t'(k), height_max);
      end

      steps_r <= steps;
      dec_width_max_r <= width_max;
      dec_height_max_r <= height_max;
      ref_slot_r <= i_ctx_table[load_desc_r.ctx].ref_slot[0];
      range_r <= i_ctx_table[load_desc_r.ctx].cfg.search_range;
      pen_r <= PEN_W'(i_ctx_table[load_desc_r.ctx].cfg.penalty) << (depth_shift(
          i_ctx_table[load_desc_r.ctx].cfg.depth
      ) + 4'(!i_ctx_table[load_desc_r.ctx].cfg.block16));
      zero_mean_r <= i_ctx_table[load_desc_r.ctx].cfg.angles >= ANGLES_W'(2);
    end
  end

  always_ff @(posedge i_clk) begin
    dec_pos_t x_first;
    dec_pos_t x_last;
    dec_pos_t column;
    dec_pos_t line_first;
    dec_pos_t support_last;
    if (load_state_r == LOAD_PLACE) begin
      support_last = block16_r ? support_x_r[3] : support_x_r[7];
      for (int k = 0; k < 8; k++) begin
        column_offset_r[k] <= 3'(support_x_r[k] - support_x_r[0]);
        cur_select_r[k]    <= SEL_W'(support_x_r[k] - {support_x_r[0][DEC_POS_W-1:4], 4'b0000});
      end
      for (int k = 0; k < 4; k++) begin
        row_offset_r[k] <= 2'(support_y_r[k] - support_y_r[0]);
        group_r[k]      <= load_desc_r.dec_group + DEC_GROUP_W'(support_y_r[k] - row_first_r);
      end
      cur_beat_first_r  <= LINE_BEAT_W'(support_x_r[0] >> 4);
      cur_beat_second_r <= LINE_BEAT_W'(support_last >> 4);
      cur_two_r         <= (support_x_r[0] >> 4) != (support_last >> 4);

      x_first = clamp(support_x_r[0] - dec_pos_t'(steps_r), dec_width_max_r);
      x_last  = clamp(support_last + dec_pos_t'(steps_r), dec_width_max_r);
      for (int k = 0; k < COLUMNS; k++) begin
        column = clamp(support_x_r[0] - dec_pos_t'(steps_r) + dec_pos_t'(k), dec_width_max_r);
        band_select_r[k] <= SEL_W'(column - {x_first[DEC_POS_W-1:4], 4'b0000});
      end
      band_beat_first_r  <= LINE_BEAT_W'(x_first >> 4);
      band_beat_second_r <= LINE_BEAT_W'(x_last >> 4);
      band_two_r         <= (x_first >> 4) != (x_last >> 4);

      line_first = support_y_r[0] - dec_pos_t'(steps_r);
      band_first_r     <= line_first;
      band_last_row_r  <= ROW_W'(support_y_r[3] - support_y_r[0]) + ROW_W'({steps_r, 1'b0});
      band_last_line_r <= DEC_W'(clamp(support_y_r[3] + dec_pos_t'(steps_r), dec_height_max_r));
      low_line_r       <= DEC_W'(clamp(line_first, dec_height_max_r));
    end
  end

  // ===========================================================================
  // Wait for data
  // ===========================================================================

  logic groups_present;
  logic band_ready;

  always_comb begin
    groups_present = 1'b1;
    for (int k = 0; k < 4; k++) begin
      groups_present = groups_present && present[group_r[k]];
    end
  end

  assign band_ready = band_held && (band_ctx == load_desc_r.ctx) &&
                      ((DEC_W + 1)'(band_last_line_r) < lines_ready);
  assign load_ready = groups_present && (!has_ref_r || band_ready);
  assign band_start = (load_state_r == LOAD_WAIT) && has_ref_r && !band_active;
  assign band_stop = (load_state_r == LOAD_DONE) && has_ref_r && load_desc_r.frame_last;

  // ===========================================================================
  // Window reads from the band
  // ===========================================================================

  logic                  band_busy_r;
  logic     [ ROW_W-1:0] band_row_r;
  dec_pos_t              band_line_r;
  logic                  band_half_r;
  logic                  band_row_end;
  dec_pos_t              band_line;
  logic                  band_data_r;
  logic     [ ROW_W-1:0] band_data_row_r;
  logic                  band_data_half_r;
  logic                  band_data_end_r;
  logic     [WORD_W-1:0] band_hold_r;
  logic                  window_failed_r;
  logic                  line_bad;
  logic     [  BY_W-1:0] line_row;

  assign band_low = (load_state_r == LOAD_WAIT) && load_ready && has_ref_r;
  assign band_line = clamp(band_line_r, dec_height_max_r);
  assign band_row_end = !band_two_r || band_half_r;
  assign band_rd_en = band_busy_r;
  assign band_rd_index = band_base + BAND_W'(band_line);
  assign band_rd_beat = band_half_r ? band_beat_second_r : band_beat_first_r;

  // A line is failed by a failed burst, or by a failed write of its own
  // block row in frame t-1.
  assign line_row = block16_r ? BY_W'(band_line >> 2) : BY_W'(band_line >> 1);
  assign line_bad = line_failed[band_rd_index] || fail_from_row(
      i_slot_commit, ref_slot_r, line_row
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      band_busy_r <= 1'b0;
      band_data_r <= 1'b0;
    end else begin
      if (load_state_r == LOAD_WAIT && load_ready) begin
        band_busy_r <= has_ref_r;
      end else if (band_busy_r && band_row_end && (band_row_r == band_last_row_r)) begin
        band_busy_r <= 1'b0;
      end
      band_data_r <= band_busy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      band_row_r       <= '0;
      band_line_r      <= '0;
      band_half_r      <= 1'b0;
      window_failed_r  <= 1'b0;
      band_data_row_r  <= '0;
      band_data_half_r <= 1'b0;
      band_data_end_r  <= 1'b0;
    end else begin
      if (load_state_r == LOAD_WAIT) begin
        band_row_r      <= '0;
        band_line_r     <= band_first_r;
        band_half_r     <= 1'b0;
        window_failed_r <= 1'b0;
      end else if (band_busy_r) begin
        band_half_r <= !band_row_end;
        if (band_row_end) begin
          band_row_r  <= band_row_r + 1'b1;
          band_line_r <= band_line_r + dec_pos_t'(1);
        end
        if (!band_half_r) begin
          window_failed_r <= window_failed_r || line_bad;
        end
      end
      band_data_row_r  <= band_row_r;
      band_data_half_r <= band_half_r;
      band_data_end_r  <= band_row_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (band_data_r && !band_data_half_r) begin
      band_hold_r <= band_rd_data;
    end
  end

  // ===========================================================================
  // Support reads from the current ring
  // ===========================================================================

  logic              cur_busy_r;
  logic [       1:0] cur_line_r;
  logic              cur_half_r;
  logic              cur_line_end;
  logic              cur_data_r;
  logic [       1:0] cur_data_line_r;
  logic              cur_data_half_r;
  logic              cur_data_end_r;
  logic [WORD_W-1:0] cur_hold_r;

  assign cur_line_end = !cur_two_r || cur_half_r;
  assign cur_rd_en    = cur_busy_r;
  assign cur_rd_group = group_r[cur_line_r];
  assign cur_rd_beat  = cur_half_r ? cur_beat_second_r : cur_beat_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_busy_r <= 1'b0;
      cur_data_r <= 1'b0;
    end else begin
      if (load_state_r == LOAD_WAIT && load_ready) begin
        cur_busy_r <= has_ref_r;
      end else if (cur_busy_r && cur_line_end && (cur_line_r == 2'd3)) begin
        cur_busy_r <= 1'b0;
      end
      cur_data_r <= cur_busy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_line_r      <= '0;
      cur_half_r      <= 1'b0;
      cur_data_line_r <= '0;
      cur_data_half_r <= 1'b0;
      cur_data_end_r  <= 1'b0;
    end else begin
      if (load_state_r == LOAD_WAIT) begin
        cur_line_r <= '0;
        cur_half_r <= 1'b0;
      end else if (cur_busy_r) begin
        cur_half_r <= !cur_line_end;
        if (cur_line_end) begin
          cur_line_r <= cur_line_r + 1'b1;
        end
      end
      cur_data_line_r <= cur_line_r;
      cur_data_half_r <= cur_half_r;
      cur_data_end_r  <= cur_line_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cur_data_r && !cur_data_half_r) begin
      cur_hold_r <= cur_rd_data;
    end
  end

  assign reads_idle = !band_busy_r && !band_data_r && !cur_busy_r && !cur_data_r;

  // ===========================================================================
  // Load buffer
  // ===========================================================================

  logic  [ROWS-1:0][COLUMNS-1:0][PIXEL_W-1:0] buffer_window_r;
  logic  [     3:0][        7:0][PIXEL_W-1:0] buffer_cur_r;
  pair_t                                      band_pair;
  pair_t                                      cur_pair;

  // The second beat, or the only one, is the RAM output of this cycle.
  assign band_pair = {band_rd_data, band_data_half_r ? band_hold_r : band_rd_data};
  assign cur_pair  = {cur_rd_data, cur_data_half_r ? cur_hold_r : cur_rd_data};

  always_ff @(posedge i_clk) begin
    if (band_data_r && band_data_end_r) begin
      for (int k = 0; k < COLUMNS; k++) begin
        buffer_window_r[band_data_row_r][k] <= band_pair[band_select_r[k]];
      end
    end
    if (cur_data_r && cur_data_end_r) begin
      for (int k = 0; k < 8; k++) begin
        buffer_cur_r[cur_data_line_r][k] <= cur_pair[cur_select_r[k]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_full_r <= 1'b0;
    end else if (load_state_r == LOAD_DONE) begin
      buffer_full_r <= 1'b1;
    end else if (transfer) begin
      buffer_full_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Group release
  // ===========================================================================

  // At 8x8 the two groups of a row serve the next row as its row above, so
  // they are released one row late, or at the end of the frame.
  always_comb begin
    release_groups = '0;
    if (load_state_r == LOAD_DONE && load_desc_r.row_last) begin
      if (block16_r) begin
        for (int k = 0; k < 4; k++) begin
          release_groups[load_desc_r.dec_group+DEC_GROUP_W'(k)] = 1'b1;
        end
      end else begin
        if (load_desc_r.by != '0) begin
          release_groups[load_desc_r.dec_group-DEC_GROUP_W'(2)] = 1'b1;
          release_groups[load_desc_r.dec_group-DEC_GROUP_W'(1)] = 1'b1;
        end
        if (load_desc_r.frame_last) begin
          release_groups[load_desc_r.dec_group]                 = 1'b1;
          release_groups[load_desc_r.dec_group+DEC_GROUP_W'(1)] = 1'b1;
        end
      end
    end
  end


  // ===========================================================================
  // Loaded block
  // ===========================================================================

  assign transfer        = i_transfer;
  assign o_full          = buffer_full_r;
  assign o_desc          = load_desc_r;
  assign o_has_ref       = has_ref_r;
  assign o_block16       = block16_r;
  assign o_lost          = has_ref_r && window_failed_r;
  assign o_steps         = steps_r;
  assign o_range         = range_r;
  assign o_pen           = pen_r;
  assign o_zero_mean     = zero_mean_r;
  assign o_window        = buffer_window_r;
  assign o_cur           = buffer_cur_r;
  assign o_column_offset = column_offset_r;
  assign o_row_offset    = row_offset_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_groups_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (load_state_r == LOAD_READ) |-> groups_present);
  a_band_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (load_state_r == LOAD_WAIT) && has_ref_r && band_held |-> band_ctx == load_desc_r.ctx);
  a_window_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    band_rd_en |-> (DEC_W + 1)'(band_line) < lines_ready &&
                   band_line >= dec_pos_t'(low_line_r));
`endif

endmodule
