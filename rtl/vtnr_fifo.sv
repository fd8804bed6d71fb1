// =============================================================================
// vtnr_fifo.sv : valid/ready FIFO in flops
// =============================================================================

module vtnr_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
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

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned READ_ENTRIES = 2 ** PTR_W;

  logic [  WIDTH-1:0] mem_r      [       DEPTH];
  logic [  WIDTH-1:0] read_table [READ_ENTRIES];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               push;
  logic               pop;

  assign o_ready = (count_r != COUNT_W'(DEPTH));
  assign o_valid = (count_r != '0);
  assign o_data  = read_table[rd_ptr_r];
  assign o_count = count_r;
  assign push    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;

  // pointers
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (push) begin
      wr_ptr_nxt = (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
    end
    if (pop) begin
      rd_ptr_nxt = (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
    end
    case ({
      push, pop
    })
      2'b10:   count_nxt = count_r + 1'b1;
      2'b01:   count_nxt = count_r - 1'b1;
      default: count_nxt = count_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Entries past DEPTH read zero, so every pointer value reads a defined word.
  for (genvar i = 0; i < READ_ENTRIES; i++) begin : g_read
    if (i < DEPTH) begin : g_entry
      assign read_table[i] = mem_r[i];
    end else begin : g_pad
      assign read_table[i] = '0;
    end
  end

  // storage, not reset
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  a_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
