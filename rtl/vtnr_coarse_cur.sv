// =============================================================================
// vtnr_coarse_cur.sv : ring of current decimated lines
// =============================================================================

module vtnr_coarse_cur
  import vtnr_pkg::*;
#(
    localparam int unsigned LINE_BEATS  = MAX_WIDTH / (DEC_FACTOR * STRIP_PIXELS),
    localparam int unsigned LINE_BEAT_W = $clog2(LINE_BEATS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // decimated lines from the input stage
    input logic      i_dec_valid,
    input dec_beat_t i_dec,

    // group state
    output logic [DEC_GROUPS-1:0] o_present,
    input  logic [DEC_GROUPS-1:0] i_release,

    // read port, data one cycle after the request
    input  logic                   i_rd_en,
    input  logic [DEC_GROUP_W-1:0] i_rd_group,
    input  logic [LINE_BEAT_W-1:0] i_rd_beat,
    output logic [     WORD_W-1:0] o_rd_data
);

  localparam int unsigned DEPTH = DEC_GROUPS * LINE_BEATS;

  logic [DEC_GROUPS-1:0] present_r;
  logic [DEC_GROUPS-1:0] filled;

  // ===========================================================================
  // Storage
  // ===========================================================================

  vtnr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_dec_valid),
      .i_wr_addr({i_dec.group, i_dec.beat[LINE_BEAT_W-1:0]}),
      .i_wr_data(i_dec.data),
      .i_rd_en  (i_rd_en),
      .i_rd_addr({i_rd_group, i_rd_beat}),
      .o_rd_data(o_rd_data)
  );

  // ===========================================================================
  // Group presence
  // ===========================================================================

  always_comb begin
    filled = '0;
    if (i_dec_valid && i_dec.last) begin
      filled[i_dec.group] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_r <= '0;
    end else begin
      present_r <= (present_r & ~i_release) | filled;
    end
  end

  assign o_present = present_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic                   line_open_r;
  logic [DEC_GROUP_W-1:0] line_group_r;
  logic [ DEC_BEAT_W-1:0] line_beat_r;
  logic [      CTX_W-1:0] line_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_open_r <= 1'b0;
    end else if (i_dec_valid) begin
      line_open_r <= !i_dec.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dec_valid) begin
      line_group_r <= i_dec.group;
      line_beat_r  <= i_dec.beat;
      line_ctx_r   <= i_dec.ctx;
    end
  end

  // The line buffer keeps the input stage far enough behind that a group is
  // released before the tap writes it again.
  a_tap_group_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> !present_r[i_dec.group]);
  a_tap_beat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid |-> 32'(i_dec.beat) < LINE_BEATS);
  a_tap_line_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && line_open_r |->
      (i_dec.group == line_group_r) && (i_dec.ctx == line_ctx_r) &&
      (i_dec.beat == line_beat_r + 1'b1));
  a_tap_line_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && !line_open_r |-> i_dec.beat == '0);
`endif

endmodule
