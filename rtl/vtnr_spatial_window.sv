// =============================================================================
// vtnr_spatial_window.sv : 5x5 window of the spatial filter
// =============================================================================

module vtnr_spatial_window
  import vtnr_pkg::*;
  import vtnr_spatial_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // one column a push, the arriving pixel below the four stored lines
    input logic                         i_push,
    input sample_t [SP_STORE_LINES-1:0] i_column,
    input sample_t                      i_arrive,
    input clamp_e                       i_vclamp,
    input sp_out_t                      i_out,

    // window of the output pixel, edge columns and rows repeated
    output window_t o_window,
    output sp_out_t o_out
);

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                                   entry_valid_r;
  taps_t                                  entry_taps_r;
  clamp_e                                 entry_vclamp_r;
  sp_out_t                                entry_out_r;

  taps_t                                  column_taps;
  logic    [SP_COLSUM_W-1:0]              column_sum;
  column_t                                entry_column;

  window_t                                window_r;
  sp_out_t                                window_out_r;

  // source columns of each window column, one-hot
  logic    [    SP_TAPS-1:0][SP_TAPS-1:0] select_r;

  // ===========================================================================
  // Entry register
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= 1'b0;
      entry_out_r   <= '0;
    end else begin
      entry_valid_r <= i_push;
      entry_out_r   <= i_out;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_taps_r   <= {i_arrive, i_column};
    entry_vclamp_r <= i_vclamp;
  end

  // ===========================================================================
  // Column sum
  // ===========================================================================

  assign column_taps = clamp_taps(entry_taps_r, entry_vclamp_r);

  always_comb begin
    column_sum = SP_COLSUM_W'(column_taps[0]) + SP_COLSUM_W'(column_taps[4])
               + (SP_COLSUM_W'(column_taps[1]) << 2) + (SP_COLSUM_W'(column_taps[3]) << 2)
               + (SP_COLSUM_W'(column_taps[2]) << 2) + (SP_COLSUM_W'(column_taps[2]) << 1);
  end

  assign entry_column.taps = column_taps;
  assign entry_column.sum  = column_sum;

  // ===========================================================================
  // Window shift
  // ===========================================================================

  // Only pushes enter the window, so a bubble never splits two columns.
  always_ff @(posedge i_clk) begin
    if (entry_valid_r) begin
      for (int unsigned i = 0; i < SP_TAPS - 1; i++) begin
        window_r[i] <= window_r[i+1];
      end
      window_r[SP_TAPS-1] <= entry_column;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_out_r <= '0;
    end else begin
      window_out_r <= entry_out_r;
    end
  end

  // The horizontal clamp is decoded as the output enters the window stage,
  // so the window reaches the datapath through one AND-OR level instead of
  // a decode that fans out to every column.
  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < SP_TAPS; i++) begin
      for (int unsigned j = 0; j < SP_TAPS; j++) begin
        select_r[i][j] <= (clamp_source(entry_out_r.hclamp, i) == j);
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < SP_TAPS; i++) begin
      o_window[i] = '0;
      for (int unsigned j = 0; j < SP_TAPS; j++) begin
        o_window[i] = o_window[i] | (window_r[j] & {$bits(column_t) {select_r[i][j]}});
      end
    end
  end

  assign o_out = window_out_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_select_clamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    window_out_r.valid |-> o_window == clamp_window(
      window_r, window_out_r.hclamp
  ));
  a_push_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push && i_out.valid |-> i_out.hclamp inside {CLAMP_NONE, CLAMP_LOW0, CLAMP_LOW1, CLAMP_HIGH1,
                                                   CLAMP_HIGH0, CLAMP_AHEAD1_HIGH0});
  a_ahead_without_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_push && i_out.valid |-> i_out.hclamp inside {CLAMP_AHEAD1_HIGH1, CLAMP_AHEAD1_HIGH0,
                                                    CLAMP_AHEAD2_HIGH0});
`endif

endmodule
