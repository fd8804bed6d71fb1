// =============================================================================
// vtnr_fifo_props.sv : properties of the flop FIFO
// =============================================================================

module vtnr_fifo_props #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_track
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic               o_ready;
  logic               o_valid;
  logic [  WIDTH-1:0] o_data;
  logic [COUNT_W-1:0] o_count;

  vtnr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(o_count)
  );

  // ===========================================================================
  // Reference count and tracked token
  // ===========================================================================

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] model_count_r;
  logic               token_armed_r;
  logic [  WIDTH-1:0] token_data_r;
  logic [COUNT_W-1:0] token_ahead_r;
  logic               token_arm;
  logic               token_leave;
  logic               head_hold_r;
  logic [  WIDTH-1:0] head_data_r;
  logic [  PTR_W-1:0] token_slot;

  assign push        = i_valid && o_ready;
  assign pop         = o_valid && i_ready;
  assign token_arm   = push && i_track && !token_armed_r;
  assign token_leave = pop && token_armed_r && (token_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
      token_armed_r <= 1'b0;
      token_ahead_r <= '0;
      head_hold_r   <= 1'b0;
    end else begin
      model_count_r <= model_count_r + COUNT_W'(push) - COUNT_W'(pop);
      head_hold_r   <= o_valid && !i_ready;
      if (token_arm) begin
        token_armed_r <= 1'b1;
        token_ahead_r <= o_count - COUNT_W'(pop);
      end else if (token_leave) begin
        token_armed_r <= 1'b0;
      end else if (token_armed_r && pop) begin
        token_ahead_r <= token_ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (token_arm) begin
      token_data_r <= i_data;
    end
    head_data_r <= o_data;
  end

  // storage slot of the token, for the induction helpers
  always_comb begin
    if (32'(u_fifo.rd_ptr_r) + 32'(token_ahead_r) >= DEPTH) begin
      token_slot = PTR_W'(32'(u_fifo.rd_ptr_r) + 32'(token_ahead_r) - DEPTH);
    end else begin
      token_slot = PTR_W'(32'(u_fifo.rd_ptr_r) + 32'(token_ahead_r));
    end
  end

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
  end

  always_comb begin
    if (i_rst_n) begin
      f_count_model : assert (o_count == model_count_r);
      f_no_overflow : assert (32'(o_count) <= DEPTH);
      f_valid_count : assert (o_valid == (o_count != '0));
      f_ready_room : assert (o_ready == (32'(o_count) != DEPTH));
      f_token_held : assert (!token_armed_r || (token_ahead_r < o_count));
      f_token_order : assert (!token_leave || (o_data == token_data_r));
      f_head_stable : assert (!head_hold_r || (o_valid && o_data == head_data_r));

      // induction helpers
      h_rd_ptr_range : assert (32'(u_fifo.rd_ptr_r) < DEPTH);
      h_wr_ptr_range : assert (32'(u_fifo.wr_ptr_r) < DEPTH);
      h_ptr_distance :
      assert ((32'(u_fifo.rd_ptr_r) + 32'(o_count)) % DEPTH == 32'(u_fifo.wr_ptr_r));
      h_token_slot : assert (!token_armed_r || (u_fifo.mem_r[token_slot] == token_data_r));

      c_token_through_full : cover (token_leave && token_data_r != '0 && head_hold_r);
      c_full_pop : cover (32'(o_count) == DEPTH && pop);
    end
  end
`else

  // ===========================================================================
  // Simulation form
  // ===========================================================================

  int unsigned failures = 0;
  int unsigned tokens_checked = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && token_leave) begin
      tokens_checked <= tokens_checked + 1;
    end
  end

  a_count_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == model_count_r)
  else fail("count differs from pushes minus pops");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_count) <= DEPTH)
  else fail("count above depth");

  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_count != '0))
  else fail("o_valid differs from count > 0");

  a_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready == (32'(o_count) != DEPTH))
  else fail("o_ready differs from count < depth");

  a_token_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    token_armed_r |-> token_ahead_r < o_count)
  else fail("tracked token lost");

  a_token_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_leave |-> o_data == token_data_r)
  else fail("tracked token left with other data");

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else fail("head changed while stalled");

  a_token_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    token_armed_r |-> u_fifo.mem_r[token_slot] == token_data_r)
  else fail("tracked token slot overwritten");

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("ERROR fifo depth %0d time %0t: %s", DEPTH, $time, what);
    end
  endfunction
`endif

endmodule
