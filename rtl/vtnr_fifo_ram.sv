// =============================================================================
// vtnr_fifo_ram.sv : valid/ready FIFO on a one-read one-write RAM
// =============================================================================

module vtnr_fifo_ram #(
    parameter  int unsigned WIDTH   = 256,
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 5)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,

    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,

    output logic [COUNT_W-1:0] o_count
);

  // Three output entries keep the read side at one word a clock without
  // letting the RAM read enable depend on i_ready.
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned RAM_COUNT_W = $clog2(DEPTH + 1);

  logic [      PTR_W-1:0] wr_ptr_r;
  logic [      PTR_W-1:0] rd_ptr_r;
  logic [RAM_COUNT_W-1:0] ram_count_r;
  logic                   rd_pending_r;
  logic                   push;
  logic                   issue;
  logic [      WIDTH-1:0] ram_rdata;
  logic                   out_ready;
  logic [OUT_COUNT_W-1:0] out_count;

  assign o_ready = (ram_count_r != RAM_COUNT_W'(DEPTH));
  assign push    = i_valid && o_ready;
  assign issue   = (ram_count_r != '0) && ((32'(out_count) + 32'(rd_pending_r)) < OUT_DEPTH);
  assign o_count = COUNT_W'(ram_count_r) + COUNT_W'(rd_pending_r) + COUNT_W'(out_count);

  // ===========================================================================
  // RAM pointers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      ram_count_r  <= '0;
      rd_pending_r <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (issue) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      case ({
        push, issue
      })
        2'b10:   ram_count_r <= ram_count_r + 1'b1;
        2'b01:   ram_count_r <= ram_count_r - 1'b1;
        default: ram_count_r <= ram_count_r;
      endcase
      rd_pending_r <= issue;
    end
  end

  vtnr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_data),
      .i_rd_en  (issue),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_rdata)
  );

  // ===========================================================================
  // Output stage
  // ===========================================================================

  logic [      WIDTH-1:0] out_data_r  [OUT_DEPTH];
  logic [      WIDTH-1:0] out_table   [        4];
  logic [            1:0] out_wr_r;
  logic [            1:0] out_rd_r;
  logic [OUT_COUNT_W-1:0] out_count_r;
  logic                   pop;

  assign o_valid   = (out_count_r != '0);
  assign o_data    = out_table[out_rd_r];
  assign pop       = o_valid && i_ready;
  assign out_count = out_count_r;
  assign out_ready = (32'(out_count_r) < OUT_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_wr_r    <= '0;
      out_rd_r    <= '0;
      out_count_r <= '0;
    end else begin
      if (rd_pending_r) begin
        out_wr_r <= (out_wr_r == 2'(OUT_DEPTH - 1)) ? '0 : out_wr_r + 1'b1;
      end
      if (pop) begin
        out_rd_r <= (out_rd_r == 2'(OUT_DEPTH - 1)) ? '0 : out_rd_r + 1'b1;
      end
      case ({
        rd_pending_r, pop
      })
        2'b10:   out_count_r <= out_count_r + 1'b1;
        2'b01:   out_count_r <= out_count_r - 1'b1;
        default: out_count_r <= out_count_r;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_pending_r) begin
      out_data_r[out_wr_r] <= ram_rdata;
    end
  end

  // the fourth pointer value is never reached and reads zero
  assign out_table[0] = out_data_r[0];
  assign out_table[1] = out_data_r[1];
  assign out_table[2] = out_data_r[2];
  assign out_table[3] = '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pending_r |-> out_ready);
  a_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
