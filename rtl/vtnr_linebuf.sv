// =============================================================================
// vtnr_linebuf.sv : three-block-row line buffer and port arbiter
// =============================================================================

module vtnr_linebuf
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic    [LB_PORTS-1:0] i_req_valid,
    output logic    [LB_PORTS-1:0] o_req_ready,
    input  lb_req_t [LB_PORTS-1:0] i_req,

    // read data LB_RD_LATENCY cycles after the request is taken
    output logic [LB_PORTS-1:0] o_rsp_valid,
    output logic [  WORD_W-1:0] o_rsp_data
);

  localparam int unsigned PORT_W = $clog2(LB_PORTS);
  localparam int unsigned PORT_ENTRIES = 2 ** PORT_W;

  logic    [    LB_PORTS-1:0] grant;
  logic    [      PORT_W-1:0] grant_index;
  logic    [      PORT_W-1:0] last_r;
  logic                       taken;
  lb_req_t                    req;
  logic    [PORT_ENTRIES-1:0] valid_table;
  lb_req_t [PORT_ENTRIES-1:0] req_table;
  logic                       ram_en_r;
  lb_req_t                    ram_req_r;
  logic    [   LB_ADDR_W-1:0] ram_addr;
  logic    [      WORD_W-1:0] ram_rdata;
  logic    [    LB_PORTS-1:0] read_stage1_r;
  logic    [    LB_PORTS-1:0] read_stage2_r;

  // ===========================================================================
  // Round-robin arbiter
  // ===========================================================================

  // Port index 7 does not exist. It reads as an idle port so that every
  // index of the tables is defined.
  always_comb begin
    valid_table               = '0;
    valid_table[LB_PORTS-1:0] = i_req_valid;
    req_table                 = '0;
    req_table[LB_PORTS-1:0]   = i_req;
  end

  // The port after the last one granted has the highest priority.
  always_comb begin
    grant       = '0;
    grant_index = '0;
    for (int offset = LB_PORTS; offset >= 1; offset--) begin
      int unsigned port;
      port = 32'(last_r) + 32'(offset);
      if (port >= LB_PORTS) begin
        port = port - LB_PORTS;
      end
      if (valid_table[PORT_W'(port)]) begin
        grant       = '0;
        grant[port] = 1'b1;
        grant_index = PORT_W'(port);
      end
    end
  end

  assign o_req_ready = grant;
  assign taken       = |grant;
  assign req         = req_table[grant_index];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= PORT_W'(LB_PORTS - 1);
    end else if (taken) begin
      last_r <= grant_index;
    end
  end

  // ===========================================================================
  // Request register
  // ===========================================================================

  // The granted request is registered before the RAM so that the arbiter and
  // the request mux have a cycle apart from the tree to the macros. The RAM
  // output then goes straight to the ports to keep LB_RD_LATENCY at 2.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_en_r <= 1'b0;
    end else begin
      ram_en_r <= taken;
    end
  end

  always_ff @(posedge i_clk) begin
    if (taken) begin
      ram_req_r <= req;
    end
  end

  // ===========================================================================
  // Line RAM
  // ===========================================================================

  // LB_WORDS is a power of two, so line and word concatenate to the address.
  assign ram_addr = {ram_req_r.line, ram_req_r.word};

  vtnr_ram_sp #(
      .DEPTH(LB_DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en_r),
      .i_we   (ram_req_r.write),
      .i_addr (ram_addr),
      .i_wdata(ram_req_r.wdata),
      .o_rdata(ram_rdata)
  );

  // ===========================================================================
  // Read response
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_stage1_r <= '0;
      read_stage2_r <= '0;
    end else begin
      read_stage1_r <= req.write ? '0 : grant;
      read_stage2_r <= read_stage1_r;
    end
  end

  assign o_rsp_valid = read_stage2_r;
  assign o_rsp_data  = ram_rdata;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_line_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken |-> (32'(req.line) < LB_LINES));
  a_ram_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_en_r |-> (ram_req_r.write == (read_stage1_r == '0)));

  for (genvar port = 0; port < LB_PORTS; port++) begin : g_port_check
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[port] && !o_req_ready[port]
      |=> i_req_valid[port] && $stable(
        i_req[port]
    ));
    a_rsp_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[port] && o_req_ready[port] && !i_req[port].write
      |-> ##LB_RD_LATENCY o_rsp_valid[port]);
  end
`endif

endmodule
