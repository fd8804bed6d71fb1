// =============================================================================
// vtnr_input_slice.sv : two-beat video input register slice
// =============================================================================

module vtnr_input_slice
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Stream video in
    input  logic                  i_s_tvalid,
    output logic                  o_s_tready,
    input  logic [   PIXEL_W-1:0] i_s_tdata,
    input  logic [TUSER_IN_W-1:0] i_s_tuser,
    input  logic                  i_s_tlast,

    // input stage
    input  logic               i_idle,
    input  logic               i_start_ok,
    input  logic               i_idle_nxt,
    input  logic               i_open_nxt,
    output logic               o_valid,
    input  logic               i_take,
    output logic               o_user,
    output logic               o_last,
    output logic [PIXEL_W-1:0] o_data,
    output logic               o_sof_seen,
    output logic [STEER_W-1:0] o_sof_steer
);

  typedef struct packed {
    logic [STEER_W-1:0] steer;
    logic               user;
    logic               last;
    logic [PIXEL_W-1:0] data;
  } beat_t;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  beat_t               port_beat;
  logic                port_take;
  beat_t               head_r;
  beat_t               head_nxt;
  logic                head_valid_r;
  logic                head_valid_nxt;
  beat_t               spare_r;
  beat_t               spare_nxt;
  logic                spare_valid_r;
  logic                spare_valid_nxt;
  logic                pop;
  logic                port_ready_r;
  logic                port_ready_nxt;
  logic                peek_valid_r;
  logic                peek_user_r;
  logic  [STEER_W-1:0] peek_steer_r;

  // ===========================================================================
  // Head and spare entries
  // ===========================================================================

  assign port_beat.steer = i_s_tuser[TUSER_IN_W-1:1];
  assign port_beat.user  = i_s_tuser[0];
  assign port_beat.last  = i_s_tlast;
  assign port_beat.data  = i_s_tdata;
  assign port_take       = i_s_tvalid && o_s_tready;
  assign pop             = head_valid_r && i_take;

  always_comb begin
    head_nxt        = head_r;
    head_valid_nxt  = head_valid_r && !pop;
    spare_nxt       = spare_r;
    spare_valid_nxt = spare_valid_r;

    if (!head_valid_nxt && spare_valid_r) begin
      head_nxt        = spare_r;
      head_valid_nxt  = 1'b1;
      spare_valid_nxt = 1'b0;
    end

    if (port_take) begin
      if (!head_valid_nxt) begin
        head_nxt       = port_beat;
        head_valid_nxt = 1'b1;
      end else begin
        spare_nxt       = port_beat;
        spare_valid_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    head_r  <= head_nxt;
    spare_r <= spare_nxt;
  end

  // ===========================================================================
  // Ready and peek
  // ===========================================================================

  // TREADY stays low behind a TUSER or TLAST beat until the stage has taken it,
  // so the stage knows whether a frame has ended before the next beat enters.
  // Between frames only a beat already seen without TUSER is taken, because a
  // start of frame must stay at the port until its grant. A beat that is not
  // taken is presented again unchanged, so the peek registers hold its TUSER.
  assign port_ready_nxt = !spare_valid_nxt
                       && !(head_valid_nxt && (head_nxt.user || head_nxt.last))
                       && (i_open_nxt
                           || (i_idle_nxt && i_s_tvalid && !port_take && !i_s_tuser[0]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r  <= 1'b0;
      spare_valid_r <= 1'b0;
      port_ready_r  <= 1'b0;
      peek_valid_r  <= 1'b0;
      peek_user_r   <= 1'b0;
      peek_steer_r  <= '0;
    end else begin
      head_valid_r  <= head_valid_nxt;
      spare_valid_r <= spare_valid_nxt;
      port_ready_r  <= port_ready_nxt;
      peek_valid_r  <= i_s_tvalid && !port_take;
      peek_user_r   <= i_s_tuser[0];
      peek_steer_r  <= i_s_tuser[TUSER_IN_W-1:1];
    end
  end

  // ENABLE and the commit state gate TREADY directly between frames, because a
  // registered copy would lag a register write by one cycle.
  assign o_s_tready = port_ready_r && i_rst_n && (!i_idle || i_start_ok);

  // ===========================================================================
  // Stage outputs
  // ===========================================================================

  assign o_valid = head_valid_r;
  assign o_user = head_r.user;
  assign o_last = head_r.last;
  assign o_data = head_r.data;

  // start of frame in the slice, or waiting at the port
  assign o_sof_seen = head_valid_r ? head_r.user : (peek_valid_r && peek_user_r);
  assign o_sof_steer = head_valid_r ? head_r.steer : peek_steer_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_port_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    peek_valid_r |-> i_s_tvalid && (i_s_tuser == {peek_steer_r, peek_user_r}));
  a_idle_take_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_idle && o_s_tready |-> peek_valid_r && !peek_user_r);
  a_slice_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_take |-> !spare_valid_r);
  a_slice_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> head_valid_r);
  a_tready_behind_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r && (head_r.user || head_r.last) |-> !o_s_tready);
`endif

endmodule
