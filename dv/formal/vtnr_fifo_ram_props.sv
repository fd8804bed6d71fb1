// =============================================================================
// vtnr_fifo_ram_props.sv : properties of the RAM FIFO
// =============================================================================

module vtnr_fifo_ram_props #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 5)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_track
);

  // RAM words, the read in flight and the three output entries
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned CAPACITY = DEPTH + OUT_DEPTH;
  localparam int unsigned WAIT_W = 2;
  localparam int unsigned MAX_WAIT = 2;

  logic               o_ready;
  logic               o_valid;
  logic [  WIDTH-1:0] o_data;
  logic [COUNT_W-1:0] o_count;

  vtnr_fifo_ram #(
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
  logic [ WAIT_W-1:0] wait_r;
  logic               waiting;

  assign push        = i_valid && o_ready;
  assign pop         = o_valid && i_ready;
  assign token_arm   = push && i_track && !token_armed_r;
  assign token_leave = pop && token_armed_r && (token_ahead_r == '0);
  assign waiting     = (o_count != '0) && !o_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
      token_armed_r <= 1'b0;
      token_ahead_r <= '0;
      head_hold_r   <= 1'b0;
      wait_r        <= '0;
    end else begin
      model_count_r <= model_count_r + COUNT_W'(push) - COUNT_W'(pop);
      head_hold_r   <= o_valid && !i_ready;
      wait_r        <= (waiting && wait_r != WAIT_W'(MAX_WAIT + 1)) ? wait_r + 1'b1 : '0;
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

  // ===========================================================================
  // Proof form
  // ===========================================================================

`ifdef FORMAL
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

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
      f_no_overflow : assert (32'(o_count) <= CAPACITY);
      f_ready_room : assert (32'(o_count) >= DEPTH || o_ready);
      f_valid_count : assert (!o_valid || o_count != '0);
      f_valid_soon : assert (!waiting || 32'(wait_r) < MAX_WAIT);
      f_token_held : assert (!token_armed_r || (token_ahead_r < o_count));
      f_token_order : assert (!token_leave || (o_data == token_data_r));
      f_head_stable : assert (!head_hold_r || (o_valid && o_data == head_data_r));
      f_out_room : assert (!u_fifo.rd_pending_r || u_fifo.out_ready);
    end
  end

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------

  // Entries ahead of the token sit in the output stage first, then in the
  // read in flight, then in the RAM from the read pointer on.
  logic [COUNT_W-1:0] out_count;
  logic [COUNT_W-1:0] staged;
  logic [        1:0] token_out_slot;
  logic [  PTR_W-1:0] token_ram_slot;
  logic [       31:0] ram_offset;

  assign out_count = COUNT_W'(u_fifo.out_count_r);
  assign staged    = out_count + COUNT_W'(u_fifo.rd_pending_r);
  assign token_out_slot = 2'((32'(u_fifo.out_rd_r) + 32'(token_ahead_r)) % OUT_DEPTH);
  assign ram_offset = 32'(token_ahead_r) - 32'(staged);
  assign token_ram_slot = PTR_W'((32'(u_fifo.rd_ptr_r) + ram_offset) % DEPTH);

  always_comb begin
    if (i_rst_n) begin
      h_rd_ptr_range : assert (32'(u_fifo.rd_ptr_r) < DEPTH);
      h_wr_ptr_range : assert (32'(u_fifo.wr_ptr_r) < DEPTH);
      h_ram_count : assert (32'(u_fifo.ram_count_r) <= DEPTH);
      h_ptr_distance :
      assert ((32'(u_fifo.rd_ptr_r) + 32'(u_fifo.ram_count_r)) % DEPTH == 32'(u_fifo.wr_ptr_r));
      h_out_rd_range : assert (32'(u_fifo.out_rd_r) < OUT_DEPTH);
      h_out_wr_range : assert (32'(u_fifo.out_wr_r) < OUT_DEPTH);
      h_staged : assert (32'(staged) <= OUT_DEPTH);
      h_out_distance :
      assert ((32'(u_fifo.out_rd_r) + 32'(u_fifo.out_count_r)) % OUT_DEPTH ==
              32'(u_fifo.out_wr_r));
      h_wait_pending : assert (32'(wait_r) == 0 || !waiting || u_fifo.rd_pending_r);
      if (token_armed_r && token_ahead_r < out_count) begin
        h_token_out : assert (u_fifo.out_data_r[token_out_slot] == token_data_r);
      end
      if (token_armed_r && token_ahead_r == out_count && u_fifo.rd_pending_r) begin
        h_token_read : assert (u_fifo.ram_rdata == token_data_r);
      end
      if (token_armed_r && token_ahead_r >= staged) begin
        h_token_ram : assert (u_fifo.u_ram.g_flops.u_model.mem_r[token_ram_slot] == token_data_r);
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      c_token_through_full : cover (token_leave && token_data_r != '0 && head_hold_r);
      c_full_pop : cover (32'(o_count) == CAPACITY && pop);
    end
  end
`else

  // ===========================================================================
  // Simulation form
  // ===========================================================================

  int unsigned failures = 0;
  int unsigned tokens_checked = 0;
  int unsigned full_cycles = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && token_leave) begin
      tokens_checked <= tokens_checked + 1;
    end
    if (i_rst_n && 32'(o_count) == CAPACITY) begin
      full_cycles <= full_cycles + 1;
    end
  end

  a_count_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == model_count_r)
  else fail("count differs from pushes minus pops");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_count) <= CAPACITY)
  else fail("count above capacity");

  a_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_count) < DEPTH |-> o_ready)
  else fail("o_ready low below depth");

  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_count != '0)
  else fail("o_valid with an empty FIFO");

  a_valid_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting |-> 32'(wait_r) < MAX_WAIT)
  else fail("stored entry not offered within two cycles");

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

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_fifo.rd_pending_r |-> u_fifo.out_ready)
  else fail("read returned to a full output stage");

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) begin
      $display("ERROR fifo_ram depth %0d time %0t: %s", DEPTH, $time, what);
    end
  endfunction
`endif

endmodule
