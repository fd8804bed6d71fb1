// =============================================================================
// vtnr_composer_refine.sv : composer quarter-pixel refinement engine
// =============================================================================

module vtnr_composer_refine
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // slots from the loader
    input  logic      [         1:0]              i_slot_ready,
    output logic                                  o_slot_free,
    output logic                                  o_slot_sel,
    input  desc_t                                 i_slot_desc,
    input  logic                                  i_slot_bypass,
    input  logic      [         2:0]              i_slot_refs,
    input  vec_t      [NUM_REFS-2:0]              i_slot_pred,
    input  logic      [NUM_REFS-2:0]              i_slot_poison,
    input  vec_comp_t [NUM_REFS-2:0]              i_slot_low_x,
    input  vec_comp_t [NUM_REFS-2:0]              i_slot_low_y,
    input  logic                                  i_slot_block16,
    input  logic      [ RANGE_W-1:0]              i_slot_range,
    input  logic      [NUM_REFS-2:0][LEVEL_W-1:0] i_slot_offset,   // signed

    // buffer writes
    input logic                                                 i_cur_wr,
    input logic                                                 i_cur_slot,
    input logic [             3:0]                              i_cur_line,
    input logic [STRIP_PIXELS-1:0][   PIXEL_W-1:0]              i_cur_data,
    input logic [    NUM_REFS-2:0]                              i_window_wr,
    input logic                                                 i_window_slot,
    input logic [    NUM_REFS-2:0][           4:0]              i_window_line,
    input logic [    NUM_REFS-2:0]                              i_window_part,
    input logic [    NUM_REFS-2:0][SEG_PIXELS-1:0][PIXEL_W-1:0] i_window_data,

    // descriptors to the confidence unit
    output logic  o_desc_valid,
    input  logic  i_desc_ready,
    output desc_t o_desc
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int unsigned REFINED = NUM_REFS - 1;
  localparam int unsigned ROWS = 9;  // window lines one slice touches
  localparam int unsigned WIDE_W = VEC_W + 3;
  localparam int unsigned L1_W = VEC_W + 1;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // candidate tag, row and column are the offsets plus one
  typedef struct packed {
    logic [REF_W-1:0] ref_index;
    logic [1:0]       row;
    logic [1:0]       column;
  } cand_tag_t;

  localparam int unsigned TAG_W = $bits(cand_tag_t);
  typedef logic [COMP_WINDOW-1:0][PIXEL_W-1:0] window_line_t;
  typedef logic [MAX_BLOCK-1:0][PIXEL_W-1:0] cur_line_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ISSUE,
    ST_DRAIN,
    ST_FINAL
  } state_e;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // buffers
  window_line_t [          1:0][  REFINED-1:0][COMP_WINDOW-1:0] window_r;
  cur_line_t    [          1:0][MAX_BLOCK-1:0]                  cur_r;

  // sequence
  state_e                                                       state_r;
  logic                                                         slot_r;
  logic         [          1:0]                                 ref_r;
  logic         [          1:0]                                 col_r;  // candidate column, dx + 1
  logic         [          1:0]                                 row_r;  // candidate row, dy + 1
  logic         [          1:0]                                 slice_r;
  logic                                                         last_slice;
  logic                                                         last_cand;
  logic                                                         cand_ok;
  logic                                                         issue;
  wide_t                                                        cand_x;
  vec_t                                                         pred_sel;
  vec_comp_t                                                    low_x_sel;
  vec_comp_t                                                    low_y_sel;
  wide_t                                                        cand_y;
  wide_t                                                        limit;
  wide_t                                                        range_limit;
  logic         [          5:0]                                 issued_r;
  logic         [          5:0]                                 returned_r;
  logic                                                         finish;

  // settings of the slot in work
  vec_t         [  REFINED-1:0]                                 pred_r;
  vec_comp_t    [  REFINED-1:0]                                 low_x_r;
  vec_comp_t    [  REFINED-1:0]                                 low_y_r;
  logic                                                         block16_r;
  logic         [  RANGE_W-1:0]                                 range_r;
  logic         [  REFINED-1:0][  LEVEL_W-1:0]                  offset_r;

  // operand stage 1
  logic                                                         p1_valid_r;
  logic                                                         p1_first_r;
  logic                                                         p1_last_r;
  cand_tag_t                                                    p1_tag_r;
  logic         [          1:0]                                 p1_fx_r;
  logic         [          1:0]                                 p1_fy_r;
  logic                                                         p1_ox_r;
  logic                                                         p1_block16_r;
  window_line_t [     ROWS-1:0]                                 p1_rows_r;
  logic         [SAD_UNITS-1:0][  PIXEL_W-1:0]                  p1_cur_r;
  logic         [  LEVEL_W-1:0]                                 p1_offset_r;

  // operand stage 2, the array inputs
  logic                                                         p2_valid_r;
  logic                                                         p2_first_r;
  logic                                                         p2_last_r;
  cand_tag_t                                                    p2_tag_r;
  logic         [          1:0]                                 p2_fx_r;
  logic         [          1:0]                                 p2_fy_r;
  logic         [SAD_UNITS-1:0][  PIXEL_W-1:0]                  p2_cur_r;
  logic         [SAD_UNITS-1:0][          3:0][    PIXEL_W-1:0] p2_ref_r;
  logic         [  LEVEL_W-1:0]                                 p2_offset_r;

  // costs
  logic                                                         sad_valid;
  cand_tag_t                                                    sad_tag;
  logic         [    SAD_W-1:0]                                 sad;
  logic                                                         cost_valid_r;
  logic         [          1:0]                                 cost_ref_r;
  vec_t                                                         cost_vec_r;
  logic         [     L1_W-1:0]                                 cost_l1_r;
  logic         [    SAD_W-1:0]                                 cost_sad_r;
  logic         [  REFINED-1:0]                                 best_valid_r;
  vec_t         [  REFINED-1:0]                                 best_vec_r;
  logic         [  REFINED-1:0][     L1_W-1:0]                  best_l1_r;
  logic         [  REFINED-1:0][    SAD_W-1:0]                  best_sad_r;

  // results
  logic         [  NUM_CTX-1:0][  REFINED-1:0]                  sticky_r;
  logic                                                         out_valid_r;
  desc_t                                                        out_r;
  logic                                                         out_free;

  // ===========================================================================
  // Buffers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (i_cur_wr) begin
      cur_r[i_cur_slot][i_cur_line] <= i_cur_data;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < REFINED; index++) begin
      if (i_window_wr[index]) begin
        if (i_window_part[index]) begin
          window_r[i_window_slot][index][i_window_line[index]][COMP_WINDOW-1] <= i_window_data[index][0];
        end else begin
          window_r[i_window_slot][index][i_window_line[index]][SEG_PIXELS-1:0] <= i_window_data[index];
        end
      end
    end
  end

  // ===========================================================================
  // Slot settings
  // ===========================================================================

  // The settings are copied while idle, so the candidate arithmetic starts
  // from local flops and not from the loader's slot select. They hold from
  // the ready slot's first cycle until it is freed.
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE) begin
      pred_r    <= i_slot_pred;
      low_x_r   <= i_slot_low_x;
      low_y_r   <= i_slot_low_y;
      block16_r <= i_slot_block16;
      range_r   <= i_slot_range;
      offset_r  <= i_slot_offset;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // Candidates run in raster order, and a later one wins only with a lower
  // cost or a shorter vector at equal cost. A candidate outside the range
  // takes a cycle and is not issued.
  assign limit = wide_t'({i_slot_range, 2'b00});
  assign range_limit = wide_t'({range_r, 2'b00});
  always_comb begin
    pred_sel  = pred_r[0];
    low_x_sel = low_x_r[0];
    low_y_sel = low_y_r[0];
    for (int index = 1; index < REFINED; index++) begin
      if (ref_r == 2'(index)) begin
        pred_sel  = pred_r[index];
        low_x_sel = low_x_r[index];
        low_y_sel = low_y_r[index];
      end
    end
  end

  assign cand_x = wide_t'(pred_sel.x) + wide_t'(col_r) - wide_t'(1);
  assign cand_y = wide_t'(pred_sel.y) + wide_t'(row_r) - wide_t'(1);
  assign cand_ok    = (cand_x <= range_limit) && (cand_x >= -range_limit) && (cand_y <= range_limit)
                   && (cand_y >= -range_limit);
  assign last_slice = !block16_r || (slice_r == 2'd3) || !cand_ok;
  assign last_cand = (col_r == 2'd2) && (row_r == 2'd2);
  assign issue = (state_r == ST_ISSUE) && cand_ok;
  assign out_free = !out_valid_r || i_desc_ready;
  assign finish = (state_r == ST_FINAL) && out_free;
  assign o_slot_sel = slot_r;
  assign o_slot_free = finish;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      slot_r  <= 1'b0;
      ref_r   <= '0;
      col_r   <= '0;
      row_r   <= '0;
      slice_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          ref_r   <= '0;
          col_r   <= '0;
          row_r   <= '0;
          slice_r <= '0;
          if (i_slot_ready[slot_r]) begin
            state_r <= i_slot_bypass ? ST_FINAL : ST_ISSUE;
          end
        end
        ST_ISSUE: begin
          slice_r <= last_slice ? 2'd0 : slice_r + 1'b1;
          if (last_slice) begin
            col_r <= (col_r == 2'd2) ? 2'd0 : col_r + 1'b1;
            if (col_r == 2'd2) begin
              row_r <= (row_r == 2'd2) ? 2'd0 : row_r + 1'b1;
            end
            if (last_cand) begin
              ref_r <= ref_r + 1'b1;
              if (3'(ref_r) + 3'd1 == i_slot_refs) begin
                state_r <= ST_DRAIN;
              end
            end
          end
        end
        ST_DRAIN: begin
          if ((issued_r == returned_r) && !cost_valid_r && !p1_valid_r && !p2_valid_r) begin
            state_r <= ST_FINAL;
          end
        end
        default: begin
          if (out_free) begin
            state_r <= ST_IDLE;
            slot_r  <= !slot_r;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r   <= '0;
      returned_r <= '0;
    end else if (state_r == ST_IDLE) begin
      issued_r   <= '0;
      returned_r <= '0;
    end else begin
      if (issue && last_slice) begin
        issued_r <= issued_r + 1'b1;
      end
      if (sad_valid) begin
        returned_r <= returned_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Operand stage 1: window lines and current lines of the slice
  // ===========================================================================

  // At 16x16 a slice reads only its first five lines, and the rest are capped
  // at the last window line.
  function automatic logic [4:0] window_line(input logic [4:0] base, input int row);
    int line;
    line = 32'(base) + row;
    return (line > COMP_WINDOW - 1) ? 5'(COMP_WINDOW - 1) : 5'(line);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [4:0] line_base;
    logic       ox;
    logic       oy;
    if (issue) begin
      ox = (cand_x >>> 2) != wide_t'(low_x_sel);
      oy = (cand_y >>> 2) != wide_t'(low_y_sel);
      line_base = {1'b0, slice_r, 2'b00} + 5'(oy);
      p1_first_r   <= (slice_r == 2'd0);
      p1_last_r    <= last_slice;
      p1_tag_r     <= '{ref_index: ref_r, row: row_r, column: col_r};
      p1_fx_r      <= 2'(cand_x);
      p1_fy_r      <= 2'(cand_y);
      p1_ox_r      <= ox;
      p1_block16_r <= block16_r;
      for (int row = 0; row < ROWS; row++) begin
        for (int index = 0; index < REFINED; index++) begin
          if (ref_r == 2'(index)) begin
            p1_rows_r[row] <= window_r[slot_r][index][window_line(line_base, row)];
          end
        end
      end
      p1_offset_r <= offset_r[0];
      for (int index = 1; index < REFINED; index++) begin
        if (ref_r == 2'(index)) begin
          p1_offset_r <= offset_r[index];
        end
      end
      for (int unit = 0; unit < SAD_UNITS; unit++) begin
        if (block16_r) begin
          p1_cur_r[unit] <= cur_r[slot_r][{slice_r, 2'(unit/16)}][unit%16];
        end else begin
          p1_cur_r[unit] <= cur_r[slot_r][unit/8][unit%8];
        end
      end
    end
  end

  // ===========================================================================
  // Operand stage 2: four samples per unit
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    int line;
    int column;
    if (p1_valid_r) begin
      p2_first_r <= p1_first_r;
      p2_last_r  <= p1_last_r;
      p2_tag_r   <= p1_tag_r;
      p2_fx_r    <= p1_fx_r;
      p2_fy_r    <= p1_fy_r;
      p2_cur_r   <= p1_cur_r;
      p2_offset_r <= p1_offset_r;
      for (int unit = 0; unit < SAD_UNITS; unit++) begin
        line   = p1_block16_r ? unit / 16 : unit / 8;
        column = (p1_block16_r ? unit % 16 : unit % 8) + 32'(p1_ox_r);
        p2_ref_r[unit][0] <= p1_rows_r[line][column];
        p2_ref_r[unit][1] <= p1_rows_r[line][column+1];
        p2_ref_r[unit][2] <= p1_rows_r[line+1][column];
        p2_ref_r[unit][3] <= p1_rows_r[line+1][column+1];
      end
    end
  end

  vtnr_sad_array #(
      .TAG_W(TAG_W)
  ) u_sad_array (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(p2_valid_r),
      .i_first(p2_first_r),
      .i_last (p2_last_r),
      .i_tag  (p2_tag_r),
      .i_fx   (p2_fx_r),
      .i_fy   (p2_fy_r),
      .i_cur  (p2_cur_r),
      .i_ref  (p2_ref_r),
      .i_offset(p2_offset_r),
      .o_valid(sad_valid),
      .o_tag  (sad_tag),
      .o_sad  (sad)
  );

  // ===========================================================================
  // Winner per reference
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cost_valid_r <= 1'b0;
    end else begin
      cost_valid_r <= sad_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    vec_t  pred;
    wide_t vx;
    wide_t vy;
    if (sad_valid) begin
      pred = i_slot_pred[0];
      for (int index = 1; index < REFINED; index++) begin
        if (sad_tag.ref_index == 2'(index)) begin
          pred = i_slot_pred[index];
        end
      end
      vx = wide_t'(pred.x) + wide_t'(sad_tag.column) - wide_t'(1);
      vy = wide_t'(pred.y) + wide_t'(sad_tag.row) - wide_t'(1);
      cost_ref_r   <= sad_tag.ref_index;
      cost_vec_r.x <= VEC_W'(vx);
      cost_vec_r.y <= VEC_W'(vy);
      cost_l1_r    <= L1_W'(vx < 0 ? -vx : vx) + L1_W'(vy < 0 ? -vy : vy);
      cost_sad_r   <= sad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_valid_r <= '0;
    end else if (state_r == ST_IDLE) begin
      best_valid_r <= '0;
    end else if (cost_valid_r) begin
      for (int index = 0; index < REFINED; index++) begin
        if (cost_ref_r == 2'(index)) begin
          best_valid_r[index] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cost_valid_r) begin
      for (int index = 0; index < REFINED; index++) begin
        if ((cost_ref_r == 2'(index))
            && (!best_valid_r[index] || (cost_sad_r < best_sad_r[index])
                || ((cost_sad_r == best_sad_r[index]) && (cost_l1_r < best_l1_r[index])))) begin
          best_vec_r[index] <= cost_vec_r;
          best_l1_r[index]  <= cost_l1_r;
          best_sad_r[index] <= cost_sad_r;
        end
      end
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  // A poisoned window fails its reference for this block and every later
  // block of the frame.
  always_ff @(posedge i_clk) begin
    logic first;
    if (!i_rst_n) begin
      sticky_r <= '0;
    end else if (finish && !i_slot_bypass) begin
      first = (i_slot_desc.bx == '0) && (i_slot_desc.by == '0);
      sticky_r[i_slot_desc.ctx] <= (first ? '0 : sticky_r[i_slot_desc.ctx]) | i_slot_poison;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (finish) begin
      out_valid_r <= 1'b1;
    end else if (i_desc_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    logic               first;
    logic [REFINED-1:0] failed;
    if (finish) begin
      first  = (i_slot_desc.bx == '0) && (i_slot_desc.by == '0);
      failed = (first ? '0 : sticky_r[i_slot_desc.ctx]) | i_slot_poison;
      out_r <= i_slot_desc;
      if (!i_slot_bypass) begin
        for (int index = 0; index < REFINED; index++) begin
          if (3'(index) < i_slot_refs) begin
            out_r.vec[index+1]       <= best_vec_r[index];
            out_r.sad[index+1]       <= best_sad_r[index];
            out_r.sad_valid[index+1] <= 1'b1;
            out_r.failed[index+1]    <= i_slot_desc.failed[index+1] || failed[index];
          end
        end
      end
    end
  end

  assign o_desc_valid = out_valid_r;
  assign o_desc       = out_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_vec_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cost_valid_r |-> (wide_t'(cost_vec_r.x) <= limit) && (wide_t'(cost_vec_r.x) >= -limit)
      && (wide_t'(cost_vec_r.y) <= limit) && (wide_t'(cost_vec_r.y) >= -limit));
  a_pred_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_ISSUE) && (col_r == 2'd1) && (row_r == 2'd1) |-> cand_ok);
  a_winner_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    finish && !i_slot_bypass |-> (best_valid_r | ~REFINED'((1 << i_slot_refs) - 1)) == '1);
  a_refs_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    finish && !i_slot_bypass |->
      (i_slot_desc.posted[NUM_REFS-1:1] | ~REFINED'((1 << i_slot_refs) - 1)) == '1);
  for (genvar index = 0; index < REFINED; index++) begin : g_best_check
    a_best_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      finish && !i_slot_bypass && (3'(index) < i_slot_refs) |->
        (wide_t'(best_vec_r[index].x) <= limit) && (wide_t'(best_vec_r[index].x) >= -limit)
        && (wide_t'(best_vec_r[index].y) <= limit) && (wide_t'(best_vec_r[index].y) >= -limit));
  end
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      o_desc
  ));
  a_offset_copied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_ISSUE) || (state_r == ST_DRAIN) |-> offset_r == i_slot_offset);
  a_cost_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sad_valid |-> (state_r == ST_ISSUE) || (state_r == ST_DRAIN));

  // A refined slot has one to three references with predictors in range, and
  // a ready slot keeps its settings until it is freed. Bypass slots may
  // carry no reference.
  localparam int unsigned SETTINGS_W = RANGE_W + 5;  // range, references, bypass, block size

  logic                  slot_ready;
  logic                  slot_legal;
  logic [SETTINGS_W-1:0] slot_settings;

  assign slot_ready    = i_slot_ready[slot_r];
  assign slot_settings = {i_slot_range, i_slot_refs, i_slot_bypass, i_slot_block16};

  always_comb begin
    slot_legal = (i_slot_range >= RANGE_W'(MIN_RANGE)) && (i_slot_range <= RANGE_W'(MAX_RANGE)) &&
                 (i_slot_refs >= 3'd1) && (i_slot_refs <= 3'(REFINED));
    for (int index = 0; index < REFINED; index++) begin
      if ((3'(index) < i_slot_refs) &&
          ((wide_t'(i_slot_pred[index].x) > limit) || (wide_t'(i_slot_pred[index].x) < -limit) ||
           (wide_t'(i_slot_pred[index].y) > limit) || (wide_t'(i_slot_pred[index].y) < -limit))) begin
        slot_legal = 1'b0;
      end
    end
  end

  a_slot_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_ready && !i_slot_bypass |-> slot_legal);
  a_slot_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_ready && !o_slot_free |=> slot_ready && $stable(
      slot_settings
  ));
  for (genvar index = 0; index < REFINED; index++) begin : g_pred_kept
    a_pred_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_ready && !o_slot_free && (3'(index) < i_slot_refs) |=> $stable(
        i_slot_pred[index]
    ));
  end
`endif

`ifdef FORMAL
  // induction helper of the range proof, which assumes a held slot keeps its
  // range and the predictors of its references
  always_comb begin
    if (i_rst_n && ((state_r == ST_ISSUE) || (state_r == ST_DRAIN))) begin
      h_range_copied : assert (range_r == i_slot_range);
      for (int index = 0; index < REFINED; index++) begin
        if (3'(index) < i_slot_refs) begin
          assert (pred_r[index] == i_slot_pred[index]);
        end
      end
    end
  end
`endif

endmodule
