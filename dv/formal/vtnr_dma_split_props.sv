// =============================================================================
// vtnr_dma_split_props.sv : properties of the burst splitter
// =============================================================================

module vtnr_dma_split_props
  import vtnr_pkg::*;
  import vtnr_dma_pkg::*;
#(
    parameter int unsigned SIDE_W = 2
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_req_valid,
    input logic [     ADDR_W-1:0] i_req_addr,
    input logic [REQ_BEATS_W-1:0] i_req_beats,
    input logic [     SIDE_W-1:0] i_req_side,
    input logic                   i_take
);

  localparam int unsigned MAX_REQ_BEATS = 256;

  logic                   o_req_ready;
  logic                   o_valid;
  logic [BEAT_ADDR_W-1:0] o_addr;
  logic [    BURST_W-1:0] o_beats;
  logic                   o_last;
  logic [     SIDE_W-1:0] o_side;

  vtnr_dma_split #(
      .SIDE_W(SIDE_W)
  ) u_split (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req_valid(i_req_valid),
      .o_req_ready(o_req_ready),
      .i_req_addr (i_req_addr),
      .i_req_beats(i_req_beats),
      .i_req_side (i_req_side),
      .o_valid    (o_valid),
      .i_take     (i_take),
      .o_addr     (o_addr),
      .o_beats    (o_beats),
      .o_last     (o_last),
      .o_side     (o_side)
  );

  // ===========================================================================
  // Reference of the request in progress
  // ===========================================================================

  logic                   accept;
  logic                   take;
  logic                   model_busy_r;
  logic [BEAT_ADDR_W-1:0] model_addr_r;
  logic [REQ_BEATS_W-1:0] model_left_r;
  logic [     SIDE_W-1:0] model_side_r;
  logic [            4:0] model_bursts_r;
  logic                   hold_r;
  logic [BEAT_ADDR_W-1:0] hold_addr_r;
  logic [    BURST_W-1:0] hold_beats_r;
  logic                   hold_last_r;
  logic [     SIDE_W-1:0] hold_side_r;
  logic [            8:0] page_end;
  logic                   request_legal;
  logic                   burst_in_range;
  logic                   burst_in_page;
  logic                   burst_in_request;
  logic                   burst_full;
  logic                   burst_held;

  assign accept = i_req_valid && o_req_ready;
  assign take   = i_take && o_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_busy_r <= 1'b0;
      hold_r       <= 1'b0;
    end else begin
      hold_r <= o_valid && !i_take;
      if (accept) begin
        model_busy_r <= 1'b1;
      end else if (take && o_last) begin
        model_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      model_addr_r   <= i_req_addr[ADDR_W-1:BEAT_SHIFT];
      model_left_r   <= i_req_beats;
      model_side_r   <= i_req_side;
      model_bursts_r <= '0;
    end else if (take) begin
      model_addr_r   <= model_addr_r + BEAT_ADDR_W'(o_beats);
      model_bursts_r <= model_bursts_r + 1'b1;
      model_left_r   <= model_left_r - REQ_BEATS_W'(o_beats);
    end
    hold_addr_r  <= o_addr;
    hold_beats_r <= o_beats;
    hold_last_r  <= o_last;
    hold_side_r  <= o_side;
  end

  // ===========================================================================
  // Burst checks
  // ===========================================================================

  assign page_end = 9'(o_addr[PAGE_OFFSET_W-1:0]) + 9'(o_beats);
  assign request_legal = (i_req_addr[BEAT_SHIFT-1:0] == '0) && (i_req_beats != '0) &&
      (32'(i_req_beats) <= MAX_REQ_BEATS);
  assign burst_in_range = (o_beats != '0) && (32'(o_beats) <= MAX_BURST_BEATS);
  assign burst_in_page = (32'(page_end) <= PAGE_BEATS);
  assign burst_in_request = (o_addr == model_addr_r) && (o_side == model_side_r) &&
      (32'(o_beats) <= 32'(model_left_r)) &&
      (o_last == (REQ_BEATS_W'(o_beats) == model_left_r));

  // a burst that is not the last one is 16 beats or runs to the page end
  assign burst_full = o_last || (32'(o_beats) == MAX_BURST_BEATS) || (32'(page_end) == PAGE_BEATS);
  assign burst_held = (o_addr == hold_addr_r) && (o_beats == hold_beats_r) &&
      (o_last == hold_last_r) && (o_side == hold_side_r);

  // ===========================================================================
  // Proof form
  // ===========================================================================

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_req_valid || request_legal);
      assume (!i_take || o_valid);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      f_busy_model : assert (o_valid == model_busy_r);
      f_idle_ready : assert (o_valid || o_req_ready);
      f_burst_range : assert (!o_valid || burst_in_range);
      f_burst_page : assert (!o_valid || burst_in_page);
      f_burst_order : assert (!o_valid || burst_in_request);
      f_burst_full : assert (!o_valid || burst_full);
      f_burst_held : assert (!hold_r || (o_valid && burst_held));

      // induction helpers
      h_left_model : assert (!model_busy_r || (u_split.left_r == model_left_r));
      h_left_range :
      assert (!model_busy_r || (model_left_r != '0 && 32'(model_left_r) <= MAX_REQ_BEATS));

      c_cross_page :
      cover (take && !o_last && 32'(page_end) == PAGE_BEATS && 32'(o_beats) < MAX_BURST_BEATS);
      c_back_to_back : cover (take && o_last && accept && o_beats == BURST_W'(3));
      c_most_bursts : cover (take && o_last && model_bursts_r == 5'd16);
    end
  end
`else

  // ===========================================================================
  // Simulation form
  // ===========================================================================

  int unsigned failures = 0;
  int unsigned requests_done = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && take && o_last) begin
      requests_done <= requests_done + 1;
    end
  end

  m_request_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> request_legal)
  else fail("testbench sent an illegal request");

  m_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else fail("testbench took without a burst");

  a_busy_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == model_busy_r)
  else fail("o_valid differs from a request in progress");

  a_idle_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> o_req_ready)
  else fail("idle splitter refuses a request");

  a_burst_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> burst_in_range)
  else fail($sformatf("burst of %0d beats", o_beats));

  a_burst_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> burst_in_page)
  else fail($sformatf("burst at beat %0h of %0d beats crosses 4 KB", o_addr, o_beats));

  a_burst_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> burst_in_request)
  else
    fail($sformatf(
         "burst addr %0h beats %0d last %0b, expected addr %0h with %0d beats left",
         o_addr,
         o_beats,
         o_last,
         model_addr_r,
         model_left_r
         ));

  a_burst_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> burst_full)
  else fail("short burst before the last one");

  a_burst_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_take |=> o_valid && burst_held)
  else fail("burst changed before it was taken");

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("ERROR split time %0t: %s", $time, what);
    end
  endfunction
`endif

endmodule
