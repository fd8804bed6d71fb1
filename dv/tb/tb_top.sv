// =============================================================================
// tb_top.sv : top-level testbench of the Villach-TNR block
// =============================================================================

module tb_top;

  import vtnr_pkg::PIXEL_W;
  import vtnr_pkg::AXI_ID_W;
  import vtnr_pkg::ADDR_W;
  import vtnr_pkg::AXI_DATA_W;
  import vtnr_pkg::AXI_STRB_W;
  import vtnr_pkg::AXI_LEN_W;
  import vtnr_model_pkg::*;
  import vtnr_tb_pkg::*;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  // Half period in the default time unit. At 1 ps this is 320 MHz.
  localparam int CLK_HALF = 1562;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(CLK_HALF) clk = ~clk;

  // ===========================================================================
  // Block and memory
  // ===========================================================================

  vtnr_axis_if s_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  vtnr_axis_if m_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  vtnr_apb_if apb_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [  AXI_ID_W-1:0] awid;
  logic [    ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awlock;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic [           3:0] awqos;
  logic                  awvalid;
  logic                  awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] arid;
  logic [    ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  arlock;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic [           3:0] arqos;
  logic                  arvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;
  logic                  irq;

  vtnr_top u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid(s_if.tvalid),
      .o_s_axis_tready(s_if.tready),
      .i_s_axis_tdata (s_if.tdata),
      .i_s_axis_tuser ({s_if.steer, s_if.tuser}),
      .i_s_axis_tlast (s_if.tlast),
      .o_m_axis_tvalid(m_if.tvalid),
      .i_m_axis_tready(m_if.tready),
      .o_m_axis_tdata (m_if.tdata),
      .o_m_axis_tuser (m_if.tuser),
      .o_m_axis_tlast (m_if.tlast),
      .o_m_axi_awid   (awid),
      .o_m_axi_awaddr (awaddr),
      .o_m_axi_awlen  (awlen),
      .o_m_axi_awsize (awsize),
      .o_m_axi_awburst(awburst),
      .o_m_axi_awlock (awlock),
      .o_m_axi_awcache(awcache),
      .o_m_axi_awprot (awprot),
      .o_m_axi_awqos  (awqos),
      .o_m_axi_awvalid(awvalid),
      .i_m_axi_awready(awready),
      .o_m_axi_wdata  (wdata),
      .o_m_axi_wstrb  (wstrb),
      .o_m_axi_wlast  (wlast),
      .o_m_axi_wvalid (wvalid),
      .i_m_axi_wready (wready),
      .i_m_axi_bid    (bid),
      .i_m_axi_bresp  (bresp),
      .i_m_axi_bvalid (bvalid),
      .o_m_axi_bready (bready),
      .o_m_axi_arid   (arid),
      .o_m_axi_araddr (araddr),
      .o_m_axi_arlen  (arlen),
      .o_m_axi_arsize (arsize),
      .o_m_axi_arburst(arburst),
      .o_m_axi_arlock (arlock),
      .o_m_axi_arcache(arcache),
      .o_m_axi_arprot (arprot),
      .o_m_axi_arqos  (arqos),
      .o_m_axi_arvalid(arvalid),
      .i_m_axi_arready(arready),
      .i_m_axi_rid    (rid),
      .i_m_axi_rdata  (rdata),
      .i_m_axi_rresp  (rresp),
      .i_m_axi_rlast  (rlast),
      .i_m_axi_rvalid (rvalid),
      .o_m_axi_rready (rready),
      .i_apb_psel     (apb_if.psel),
      .i_apb_penable  (apb_if.penable),
      .i_apb_pwrite   (apb_if.pwrite),
      .i_apb_paddr    (apb_if.paddr),
      .i_apb_pwdata   (apb_if.pwdata),
      .i_apb_pstrb    (apb_if.pstrb),
      .i_apb_pprot    (apb_if.pprot),
      .o_apb_prdata   (apb_if.prdata),
      .o_apb_pready   (apb_if.pready),
      .o_apb_pslverr  (apb_if.pslverr),
      .o_irq          (irq)
  );

  vtnr_axi_mem #(
      .ID_W  (AXI_ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(AXI_DATA_W)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  // ===========================================================================
  // Components
  // ===========================================================================

  vtnr_model               model;
  vtnr_apb_driver          apb;
  vtnr_stream_source       source;
  vtnr_stream_sink         sink;
  vtnr_scoreboard          scoreboard;
  vtnr_perf_monitor        perf;
  vtnr_input_monitor       monitor;

  string                   test_name;
  int unsigned             seed;
  int unsigned             watchdog_limit;
  int unsigned             frames_override;
  int unsigned             spatial_arg;

  // end-of-run expectations a test may change
  bit                      expect_frames = 1'b1;
  bit                      expect_active = 1'b1;
  bit                [6:0] status_must_set = '0;
  bit                [6:0] status_extra = '0;
  bit                      perf_judge = 1'b0;
  bit                      perf_inflight_only = 1'b0;
  string                   perf_label = "";

  `include "tb_checks.svh"
  `include "tb_tasks.svh"
  `include "tb_tests.svh"
  `include "tb_tests_motion.svh"
  `include "tb_tests_ports.svh"
  `include "tb_tests_review.svh"
  `include "tb_unit_waits.svh"
  `include "tb_coverage.svh"
  `include "tb_tests_motion_random.svh"
  `include "tb_tests_config_random.svh"
  `include "tb_tests_fault_random.svh"
  `include "tb_tests_sof_corner.svh"
  `include "tb_tests_write_fail.svh"
  `include "tb_tests_trace.svh"
  `include "tb_tests_spatial.svh"
  `include "tb_tests_compound.svh"
  `include "tb_tests_apb_reset.svh"

  // ===========================================================================
  // In-flight limit
  // ===========================================================================

  // The input stage's own flag of a cycle held by the limit. The gate-level
  // netlist does not keep it.
`ifndef VTNR_GATE_LEVEL
`define VTNR_LIMIT_SIGNAL u_dut.u_input.limit_stall
`endif

  always @(posedge clk) begin
    if (rst_n === 1'b1 && perf != null) begin
      if (s_if.tvalid === 1'b1 && s_if.tready !== 1'b1) perf.input_refused();
`ifdef VTNR_LIMIT_SIGNAL
      perf.limit_signal(`VTNR_LIMIT_SIGNAL === 1'b1);
`endif
    end
  end

  // ===========================================================================
  // Test selection
  // ===========================================================================

  // Every group of tests is dispatched from a process of its own, so that no
  // process holds the code of every test. The main process sets up the
  // environment and hands its random state to the groups; the one group that
  // knows the test runs it with that state, as if the main process ran it.
  localparam int unsigned TestGroups = 14;

  bit                    test_go = 1'b0;
  string                 test_randstate;
  bit [TestGroups-1:0]   group_done = '0;
  bit [TestGroups-1:0]   group_known = '0;

`define VTNR_TEST_GROUP(INDEX, DISPATCH) \
  initial begin : g_group_``INDEX \
    bit known; \
    wait (test_go); \
    process::self().set_randstate(test_randstate); \
    DISPATCH(test_name, known); \
    group_known[INDEX] = known; \
    group_done[INDEX]  = 1'b1; \
  end

  `VTNR_TEST_GROUP(0, run_base_test)
  `VTNR_TEST_GROUP(1, run_block_test)
  `VTNR_TEST_GROUP(2, run_motion_test)
  `VTNR_TEST_GROUP(3, run_port_test)
  `VTNR_TEST_GROUP(4, run_review_test)
  `VTNR_TEST_GROUP(5, run_motion_random_test)
  `VTNR_TEST_GROUP(6, run_config_random_test)
  `VTNR_TEST_GROUP(7, run_fault_random_test)
  `VTNR_TEST_GROUP(8, run_sof_corner_test)
  `VTNR_TEST_GROUP(9, run_write_fail_test)
  `VTNR_TEST_GROUP(10, run_trace_test)
  `VTNR_TEST_GROUP(11, run_spatial_test)
  `VTNR_TEST_GROUP(12, run_compound_test)
  `VTNR_TEST_GROUP(13, run_apb_reset_test)
`undef VTNR_TEST_GROUP

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 100000;
    if (!$value$plusargs("frames=%d", frames_override)) frames_override = 0;
    if ($value$plusargs("spatial=%d", spatial_arg))
      vtnr_tb_cfg::spatial_mode = spatial_mode_e'(spatial_arg);
    else if (test_name inside {"random", "config_random", "fault_random"})
      vtnr_tb_cfg::spatial_mode = SPATIAL_DRAWN;
    process::self().srandom(seed);
    vtnr_tb_log::test_name = test_name;
    vtnr_tb_log::seed      = seed;
    vtnr_tb_log::verbose   = $test$plusargs("verbose");

    model                    = new();
    model.stats_present      = 1'b1;
    model.estimators_present = 1'b1;
    apb                      = new(apb_if);
    source                   = new(s_if);
    scoreboard               = new();
    perf                     = new();
    sink                     = new(m_if, scoreboard, perf);
    monitor                  = new(s_if, apb_if, model, scoreboard, perf);
    apb.idle();
    void'($value$plusargs("plant_mismatch=%d", scoreboard.plant_frame));

    fork
      source.run();
      sink.run();
      monitor.run();
      dram_trigger();
    join_none

    vtnr_tb_log::info($sformatf("test %s seed %0d", test_name, seed));
    test_randstate = process::self().get_randstate();
    test_go        = 1'b1;
    wait (&group_done);
    if (group_known == '0) begin
      vtnr_tb_log::error($sformatf("unknown test %s", test_name));
      $display("TEST FAILED %0d errors", vtnr_tb_log::errors);
      $fatal(1, "unknown test");
    end
    finish_run();
  end

endmodule
