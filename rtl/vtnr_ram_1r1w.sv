// =============================================================================
// vtnr_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

// Read data appears one cycle after an enabled read. A read and a write of the
// same address in one cycle return the old data.
module vtnr_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic               i_clk,
  input  logic               i_wr_en,
  input  logic [ADDR_W-1:0]  i_wr_addr,
  input  logic [WIDTH-1:0]   i_wr_data,
  input  logic               i_rd_en,
  input  logic [ADDR_W-1:0]  i_rd_addr,
  output logic [WIDTH-1:0]   o_rd_data
);

  vtnr_ram_1r1w_model #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH)
  ) u_model (
    .i_clk     (i_clk),
    .i_wr_en   (i_wr_en),
    .i_wr_addr (i_wr_addr),
    .i_wr_data (i_wr_data),
    .i_rd_en   (i_rd_en),
    .i_rd_addr (i_rd_addr),
    .o_rd_data (o_rd_data)
  );

endmodule
