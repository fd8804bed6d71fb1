// =============================================================================
// vtnr_dma_split.sv : request to burst splitter
// =============================================================================

module vtnr_dma_split
  import vtnr_pkg::*;
  import vtnr_dma_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // request
    input  logic                   i_req_valid,
    output logic                   o_req_ready,
    input  logic [     ADDR_W-1:0] i_req_addr,
    input  logic [REQ_BEATS_W-1:0] i_req_beats,
    input  logic [     SIDE_W-1:0] i_req_side,

    // next burst, held until taken
    output logic                   o_valid,
    input  logic                   i_take,
    output logic [BEAT_ADDR_W-1:0] o_addr,
    output logic [    BURST_W-1:0] o_beats,
    output logic                   o_last,
    output logic [     SIDE_W-1:0] o_side
);

  logic                   busy_r;
  logic                   busy_nxt;
  logic [BEAT_ADDR_W-1:0] addr_r;
  logic [BEAT_ADDR_W-1:0] addr_nxt;
  logic [REQ_BEATS_W-1:0] left_r;
  logic [REQ_BEATS_W-1:0] left_nxt;
  logic [     SIDE_W-1:0] side_r;
  logic [PAGE_OFFSET_W:0] page_left;
  logic [    BURST_W-1:0] limit;
  logic                   accept;

  // ===========================================================================
  // Burst size
  // ===========================================================================

  assign page_left = (PAGE_OFFSET_W + 1)'(PAGE_BEATS) - {1'b0, addr_r[PAGE_OFFSET_W-1:0]};
  assign limit = (page_left < (PAGE_OFFSET_W + 1)'(MAX_BURST_BEATS)) ?
      BURST_W'(page_left) : BURST_W'(MAX_BURST_BEATS);

  assign o_valid = busy_r;
  assign o_addr = addr_r;
  assign o_last = (left_r <= REQ_BEATS_W'(limit));
  assign o_beats = o_last ? BURST_W'(left_r) : limit;
  assign o_side = side_r;

  // ===========================================================================
  // Request state
  // ===========================================================================

  // a new request is taken in the cycle the last burst of the current one goes
  assign o_req_ready = !busy_r || (i_take && o_last);
  assign accept = i_req_valid && o_req_ready;

  always_comb begin
    busy_nxt = busy_r;
    addr_nxt = addr_r;
    left_nxt = left_r;
    if (accept) begin
      busy_nxt = 1'b1;
      addr_nxt = i_req_addr[ADDR_W-1:BEAT_SHIFT];
      left_nxt = i_req_beats;
    end else if (i_take) begin
      busy_nxt = !o_last;
      addr_nxt = addr_r + BEAT_ADDR_W'(o_beats);
      left_nxt = left_r - REQ_BEATS_W'(o_beats);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
    end
  end

  // request fields, not reset
  always_ff @(posedge i_clk) begin
    addr_r <= addr_nxt;
    left_r <= left_nxt;
    if (accept) begin
      side_r <= i_req_side;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_req_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid |-> i_req_addr[BEAT_SHIFT-1:0] == '0);
  a_req_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid |-> i_req_beats != '0 && i_req_beats <= REQ_BEATS_W'(256));
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid);
  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> 32'(addr_r[PAGE_OFFSET_W-1:0]) + 32'(o_beats) <= PAGE_BEATS);
  a_burst_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_beats != '0 && o_beats <= BURST_W'(MAX_BURST_BEATS));
`endif

endmodule
