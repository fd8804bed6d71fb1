// =============================================================================
// vtnr_macro_models.sv : memory macros on the RAM models
// =============================================================================

// Simulation views of the PDK macros for runs of the synthesized netlist. Each
// macro is the RTL model of its array, so the netlist reads what the RTL
// reads. The write mask is tied high by the wrappers and is not modelled.

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  vtnr_ram_sp_model #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_model (
      .i_clk  (clk),
      .i_en   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule

module fakeram7_2048x39 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [ 10:0] addr_in,
    input  logic [ 38:0] wd_in,
    output logic [ 38:0] rd_out
);

  vtnr_ram_sp_model #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_model (
      .i_clk  (clk),
      .i_en   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  vtnr_ram_sp_model #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_model (
      .i_clk  (clk),
      .i_en   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule

module fakeram7_128x64 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  6:0] addr_in,
    input  logic [ 63:0] wd_in,
    output logic [ 63:0] rd_out
);

  vtnr_ram_sp_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .i_clk  (clk),
      .i_en   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule

module fakeram7_256x32 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [ 31:0] wd_in,
    output logic [ 31:0] rd_out
);

  vtnr_ram_sp_model #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_model (
      .i_clk  (clk),
      .i_en   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule

module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);

  // Both clocks are i_clk in the design, so the model takes the write clock
  vtnr_ram_1r1w_model #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_model (
      .i_clk    (wclk),
      .i_wr_en  (wen_in),
      .i_wr_addr(waddr_in),
      .i_wr_data(wdata_in),
      .i_rd_en  (ren_in),
      .i_rd_addr(raddr_in),
      .o_rd_data(rdata_out)
  );

endmodule

module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);

  // Both clocks are i_clk in the design, so the model takes the write clock
  vtnr_ram_1r1w_model #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_model (
      .i_clk    (wclk),
      .i_wr_en  (wen_in),
      .i_wr_addr(waddr_in),
      .i_wr_data(wdata_in),
      .i_rd_en  (ren_in),
      .i_rd_addr(raddr_in),
      .o_rd_data(rdata_out)
  );

endmodule
