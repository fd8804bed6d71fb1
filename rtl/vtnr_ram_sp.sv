// =============================================================================
// vtnr_ram_sp.sv : single-port RAM wrapper
// =============================================================================

// Read data appears one cycle after an enabled read and holds until the next
// enabled access. Arrays over 4,096 bits map to the PDK's single-port macros
// in layout; simulation and lint use the model below.
module vtnr_ram_sp #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 256,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic               i_clk,
  input  logic               i_en,
  input  logic               i_we,
  input  logic [ADDR_W-1:0]  i_addr,
  input  logic [WIDTH-1:0]   i_wdata,
  output logic [WIDTH-1:0]   o_rdata
);

  vtnr_ram_sp_model #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH)
  ) u_model (
    .i_clk   (i_clk),
    .i_en    (i_en),
    .i_we    (i_we),
    .i_addr  (i_addr),
    .i_wdata (i_wdata),
    .o_rdata (o_rdata)
  );

endmodule
