// =============================================================================
// vtnr_coarse.sv : coarse motion estimator on decimated frames
// =============================================================================

module vtnr_coarse
  import vtnr_pkg::*;
(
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

    // descriptors to the fine estimator, coarse vector set
    output logic  o_desc_valid,
    input  logic  i_desc_ready,
    output desc_t o_desc,

    // fine search window of frame t-1, posted to cache 0
    output logic        o_post_valid,
    input  logic        i_post_ready,
    output cache_post_t o_post,
    input  handle_t     i_post_handle,

    // decimated band of frame t-1, DMA read requester RD_DEC
    output logic                     o_rd_req_valid,
    input  logic                     i_rd_req_ready,
    output dma_rd_req_t              o_rd_req,
    input  logic                     i_rd_valid,
    input  logic        [WORD_W-1:0] i_rd_data,
    input  logic                     i_rd_last,
    input  logic                     i_rd_err
);

  localparam int unsigned LINE_BEATS = MAX_WIDTH / (DEC_FACTOR * STRIP_PIXELS);
  localparam int unsigned LINE_BEAT_W = $clog2(LINE_BEATS);
  localparam int unsigned BAND_W = $clog2(DEC_BAND_ROWS);
  localparam int unsigned WINDOW = 4 + 2 * MAX_COARSE;  // 12
  localparam int unsigned ROW_W = $clog2(WINDOW);
  localparam int unsigned STEP_W = 4;
  localparam int unsigned SEL_W = $clog2(2 * STRIP_PIXELS);
  localparam int unsigned DEC_POS_W = DEC_W + 2;
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned FINE_MARGIN = 3;
  localparam int unsigned PLAIN_W = PIXEL_W + 4;
  localparam int unsigned SUBSAMPLE_W = 3;
  localparam int unsigned PEN_W = PENALTY_W + 9;
  localparam int unsigned GRID = 2 * MAX_COARSE + 1;

  typedef logic signed [DEC_POS_W-1:0] dec_pos_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [SUBSAMPLE_W-1:0] offset_t;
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
  dec_pos_t [            3:0]                  support_x_r;
  dec_pos_t [            3:0]                  support_y_r;
  logic     [            3:0][DEC_GROUP_W-1:0] group_r;
  logic     [            3:0][            1:0] column_offset_r;
  logic     [            3:0][            1:0] row_offset_r;
  logic     [LINE_BEAT_W-1:0]                  cur_beat_first_r;
  logic     [LINE_BEAT_W-1:0]                  cur_beat_second_r;
  logic                                        cur_two_r;
  logic     [            3:0][      SEL_W-1:0] cur_select_r;
  dec_pos_t                                    band_first_r;
  logic     [      ROW_W-1:0]                  band_last_row_r;
  logic     [      DEC_W-1:0]                  band_last_line_r;
  logic     [LINE_BEAT_W-1:0]                  band_beat_first_r;
  logic     [LINE_BEAT_W-1:0]                  band_beat_second_r;
  logic                                        band_two_r;
  logic     [     WINDOW-1:0][      SEL_W-1:0] band_select_r;
  logic     [     SLOT_W-1:0]                  ref_slot_r;
  logic     [    RANGE_W-1:0]                  range_r;
  logic     [      PEN_W-1:0]                  pen_r;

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
        x_base = dec_pos_t'({load_desc_r.bx, 1'b0}) - dec_pos_t'(1);
        y_base = dec_pos_t'({load_desc_r.by, 1'b0}) - dec_pos_t'(2);
        row_first_r <= dec_pos_t'({load_desc_r.by, 1'b0});
      end
      for (int k = 0; k < 4; k++) begin
        support_x_r[k] <= clamp(x_base + dec_pos_t'(k), width_max);
        support_y_r[k] <= clamp(y_base + dec_pos_t'(k), height_max);
      end

      steps_r <= steps;
      dec_width_max_r <= width_max;
      dec_height_max_r <= height_max;
      ref_slot_r <= i_ctx_table[load_desc_r.ctx].ref_slot[0];
      range_r <= i_ctx_table[load_desc_r.ctx].cfg.search_range;
      pen_r <= PEN_W'(i_ctx_table[load_desc_r.ctx].cfg.penalty) << depth_shift(
          i_ctx_table[load_desc_r.ctx].cfg.depth
      );
    end
  end

  always_ff @(posedge i_clk) begin
    dec_pos_t x_first;
    dec_pos_t x_last;
    dec_pos_t column;
    dec_pos_t line_first;
    if (load_state_r == LOAD_PLACE) begin
      for (int k = 0; k < 4; k++) begin
        column_offset_r[k] <= 2'(support_x_r[k] - support_x_r[0]);
        row_offset_r[k]    <= 2'(support_y_r[k] - support_y_r[0]);
        group_r[k]         <= load_desc_r.dec_group + DEC_GROUP_W'(support_y_r[k] - row_first_r);
        cur_select_r[k]    <= SEL_W'(support_x_r[k] - {support_x_r[0][DEC_POS_W-1:4], 4'b0000});
      end
      cur_beat_first_r  <= LINE_BEAT_W'(support_x_r[0] >> 4);
      cur_beat_second_r <= LINE_BEAT_W'(support_x_r[3] >> 4);
      cur_two_r         <= (support_x_r[0] >> 4) != (support_x_r[3] >> 4);

      x_first = clamp(support_x_r[0] - dec_pos_t'(steps_r), dec_width_max_r);
      x_last  = clamp(support_x_r[3] + dec_pos_t'(steps_r), dec_width_max_r);
      for (int k = 0; k < WINDOW; k++) begin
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

  logic  [WINDOW-1:0][WINDOW-1:0][PIXEL_W-1:0] buffer_window_r;
  logic  [       3:0][       3:0][PIXEL_W-1:0] buffer_cur_r;
  pair_t                                       band_pair;
  pair_t                                       cur_pair;

  // The second beat, or the only one, is the RAM output of this cycle.
  assign band_pair = {band_rd_data, band_data_half_r ? band_hold_r : band_rd_data};
  assign cur_pair  = {cur_rd_data, cur_data_half_r ? cur_hold_r : cur_rd_data};

  always_ff @(posedge i_clk) begin
    if (band_data_r && band_data_end_r) begin
      for (int k = 0; k < WINDOW; k++) begin
        buffer_window_r[band_data_row_r][k] <= band_pair[band_select_r[k]];
      end
    end
    if (cur_data_r && cur_data_end_r) begin
      for (int k = 0; k < 4; k++) begin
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
  // Block slots
  // ===========================================================================

  // Past the load buffer a block holds one of two slots, each with its own
  // SAD bank, so the next block's SADs are found while the one before it runs
  // the penalised loop or waits for the result stage. A slot is freed two
  // cycles after its block moves on, once the sub-sample offset has read its
  // bank.
  typedef struct packed {
    desc_t      desc;
    logic       has_ref;
    logic       lost;
    pos_t       range;
    logic [5:0] size;
    logic [2:0] steps;
    pos_t       block_x;
    pos_t       block_y;
  } slot_t;

  slot_t [1:0] slot_r;
  logic  [1:0] slot_used_r;
  logic  [1:0] slot_ready_r;
  logic        fill_bank_r;
  logic        head_bank_r;
  logic        engine_bank_r;
  logic  [1:0] free_r;
  logic  [1:0] free_bank_r;
  logic        loop_busy_r;
  logic        loop_done_r;
  logic        loop_start;
  slot_t       head_slot;
  logic        head_done;
  logic        search_start;
  logic        search_busy;
  logic        search_done;
  logic        select_done;
  step_t       best_x;
  step_t       best_y;
  logic        result_move;

  assign head_slot = slot_r[head_bank_r];
  assign transfer = buffer_full_r && !slot_used_r[fill_bank_r] && (!has_ref_r || !search_busy);
  assign search_start = transfer && has_ref_r;
  assign loop_start   = slot_used_r[head_bank_r] && slot_ready_r[head_bank_r] &&
                        head_slot.has_ref && !loop_busy_r && !loop_done_r;
  assign head_done = head_slot.has_ref ? loop_done_r : slot_ready_r[head_bank_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_used_r   <= '0;
      slot_ready_r  <= '0;
      fill_bank_r   <= 1'b0;
      head_bank_r   <= 1'b0;
      engine_bank_r <= 1'b0;
      free_r        <= '0;
      free_bank_r   <= '0;
      loop_busy_r   <= 1'b0;
      loop_done_r   <= 1'b0;
    end else begin
      if (free_r[1]) begin
        slot_used_r[free_bank_r[1]]  <= 1'b0;
        slot_ready_r[free_bank_r[1]] <= 1'b0;
      end
      if (search_done) begin
        slot_ready_r[engine_bank_r] <= 1'b1;
      end
      if (transfer) begin
        slot_used_r[fill_bank_r]  <= 1'b1;
        slot_ready_r[fill_bank_r] <= !has_ref_r;
        fill_bank_r               <= !fill_bank_r;
      end
      if (search_start) begin
        engine_bank_r <= fill_bank_r;
      end

      if (loop_start) begin
        loop_busy_r <= 1'b1;
      end else if (select_done) begin
        loop_busy_r <= 1'b0;
        loop_done_r <= 1'b1;
      end else if (result_move) begin
        loop_done_r <= 1'b0;
      end

      free_r      <= {free_r[0], result_move};
      free_bank_r <= {free_bank_r[0], head_bank_r};
      if (result_move) begin
        head_bank_r <= !head_bank_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (transfer) begin
      slot_r[fill_bank_r].desc <= load_desc_r;
      slot_r[fill_bank_r].has_ref <= has_ref_r;
      slot_r[fill_bank_r].lost <= has_ref_r && window_failed_r;
      slot_r[fill_bank_r].range <= pos_t'(range_r);
      slot_r[fill_bank_r].steps <= steps_r;
      slot_r[fill_bank_r].size <= 6'(block_pixels(block16_r) + DIM_W'(2 * FINE_MARGIN));
      slot_r[fill_bank_r].block_x <= block16_r ? pos_t'({load_desc_r.bx, 4'b0000}) :
                                                 pos_t'({load_desc_r.bx, 3'b000});
      slot_r[fill_bank_r].block_y <= block16_r ? pos_t'({load_desc_r.by, 4'b0000}) :
                                                 pos_t'({load_desc_r.by, 3'b000});
    end
  end

  // ===========================================================================
  // Candidate SADs
  // ===========================================================================

  logic  [1:0]                                     sad_valid;
  step_t [1:0]                                     sad_x;
  step_t [1:0]                                     sad_y;
  logic  [1:0][PLAIN_W-1:0]                        sad;
  logic  [1:0][   GRID-1:0][GRID-1:0][PLAIN_W-1:0] sad_table;

  vtnr_coarse_search u_search (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (search_start),
      .i_window       (buffer_window_r),
      .i_cur          (buffer_cur_r),
      .i_column_offset(column_offset_r),
      .i_row_offset   (row_offset_r),
      .i_steps        (steps_r),
      .o_busy         (search_busy),
      .o_done         (search_done),
      .o_sad_valid    (sad_valid),
      .o_sad_x        (sad_x),
      .o_sad_y        (sad_y),
      .o_sad          (sad)
  );

  // ===========================================================================
  // Prediction and penalised winner
  // ===========================================================================

  vtnr_coarse_select u_select (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sad_valid  (sad_valid),
      .i_sad_x      (sad_x),
      .i_sad_y      (sad_y),
      .i_sad        (sad),
      .i_sad_bank   (engine_bank_r),
      .i_take       (search_start),
      .i_take_bank  (fill_bank_r),
      .i_ctx        (load_desc_r.ctx),
      .i_bx         (load_desc_r.bx),
      .i_by         (load_desc_r.by),
      .i_last_column(load_desc_r.row_last),
      .i_lost       (window_failed_r),
      .i_steps      (steps_r),
      .i_pen        (pen_r),
      .i_start      (loop_start),
      .i_start_bank (head_bank_r),
      .o_done       (select_done),
      .o_best_x     (best_x),
      .o_best_y     (best_y),
      .o_table      (sad_table)
  );

  // ===========================================================================
  // Sub-sample offset
  // ===========================================================================

  logic    offset_start;
  logic    offset_valid;
  offset_t offset_x;
  offset_t offset_y;

  vtnr_coarse_surface u_surface (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_table   (sad_table),
      .i_start   (offset_start),
      .i_bank    (head_bank_r),
      .i_best_x  (best_x),
      .i_best_y  (best_y),
      .i_steps   (head_slot.steps),
      .o_valid   (offset_valid),
      .o_offset_x(offset_x),
      .o_offset_y(offset_y)
  );

  // ===========================================================================
  // Result
  // ===========================================================================

  vtnr_coarse_result #(
      .OUT_DEPTH  (OUT_DEPTH),
      .FINE_MARGIN(FINE_MARGIN)
  ) u_result (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_search_valid  (slot_used_r[head_bank_r]),
      .i_search_done   (head_done),
      .i_search_desc   (head_slot.desc),
      .i_search_ref    (head_slot.has_ref),
      .i_search_lost   (head_slot.lost),
      .i_search_range  (head_slot.range),
      .i_search_size   (head_slot.size),
      .i_search_block_x(head_slot.block_x),
      .i_search_block_y(head_slot.block_y),
      .i_best_x        (best_x),
      .i_best_y        (best_y),
      .o_move          (result_move),
      .o_offset_start  (offset_start),
      .i_offset_valid  (offset_valid),
      .i_offset_x      (offset_x),
      .i_offset_y      (offset_y),
      .o_desc_valid    (o_desc_valid),
      .i_desc_ready    (i_desc_ready),
      .o_desc          (o_desc),
      .o_post_valid    (o_post_valid),
      .i_post_ready    (i_post_ready),
      .o_post          (o_post),
      .i_post_handle   (i_post_handle)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned TRACK = 16;

  typedef struct packed {
    logic [CTX_W-1:0]    ctx;
    logic [ROWSEQ_W-1:0] rowseq;
    logic [BX_W-1:0]     bx;
    logic [BY_W-1:0]     by;
  } track_t;

  track_t                        track_r       [TRACK];
  logic      [$clog2(TRACK)-1:0] track_wr_r;
  logic      [$clog2(TRACK)-1:0] track_rd_r;
  logic      [  $clog2(TRACK):0] track_count_r;
  track_t                        track_out;
  vec_comp_t                     result_steps;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_wr_r    <= '0;
      track_rd_r    <= '0;
      track_count_r <= '0;
    end else begin
      if (i_desc_valid && o_desc_ready) begin
        track_r[track_wr_r] <= '{i_desc.ctx, i_desc.rowseq, i_desc.bx, i_desc.by};
        track_wr_r          <= track_wr_r + 1'b1;
      end
      if (o_desc_valid && i_desc_ready) begin
        track_rd_r <= track_rd_r + 1'b1;
      end
      track_count_r <= track_count_r + ($clog2(
          TRACK
      ) + 1)'(i_desc_valid && o_desc_ready) - ($clog2(
          TRACK
      ) + 1)'(o_desc_valid && i_desc_ready);
    end
  end

  assign track_out    = '{o_desc.ctx, o_desc.rowseq, o_desc.bx, o_desc.by};
  assign result_steps = vec_comp_t'(head_slot.steps);

  a_desc_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid |-> (track_count_r != '0) && (track_out == track_r[track_rd_r]));
  a_desc_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_count_r <= ($clog2(
      TRACK
  ) + 1)'(IN_DEPTH + OUT_DEPTH + 4));
  a_coarse_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_move && head_slot.has_ref |-> (vec_comp_t'(best_x) >= -result_steps) &&
                                    (vec_comp_t'(best_x) <= result_steps) &&
                                    (vec_comp_t'(best_y) >= -result_steps) &&
                                    (vec_comp_t'(best_y) <= result_steps));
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
  a_search_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) search_start |-> !search_busy);
`endif

endmodule
