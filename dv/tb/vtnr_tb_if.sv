// =============================================================================
// vtnr_tb_if.sv : stream and APB interfaces of the testbench
// =============================================================================

interface vtnr_axis_if (
    input logic clk,
    input logic rst_n
);

  import vtnr_pkg::STEER_W;

  logic                   tvalid;
  logic                   tready;
  logic            [15:0] tdata;
  logic                   tuser;
  logic [STEER_W-1:0]     steer;
  logic                   tlast;

  // Cycle count since time zero. It is updated with a nonblocking assignment
  // so every process woken by the same edge reads the same value.
  longint unsigned        cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

endinterface

interface vtnr_apb_if (
    input logic clk,
    input logic rst_n
);

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

endinterface
