// =============================================================================
// vtnr_gate_check.sv : known control outputs of the netlist
// =============================================================================

// Bound to the netlist in gate-level runs. From the first clock edge that
// samples the reset low, every valid, ready, o_apb_pready and o_irq must be 0
// or 1 at each rising edge, and o_apb_pslverr whenever o_apb_pready is high.
// The testbench checks the data.
module vtnr_gate_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic o_s_axis_tready,
    input logic o_m_axis_tvalid,
    input logic o_m_axi_awvalid,
    input logic o_m_axi_wvalid,
    input logic o_m_axi_bready,
    input logic o_m_axi_arvalid,
    input logic o_m_axi_rready,
    input logic o_apb_pready,
    input logic o_apb_pslverr,
    input logic o_irq
);

  localparam int unsigned CONTROL_COUNT = 9;

  logic [CONTROL_COUNT-1:0] controls;
  logic                     reset_seen = 1'b0;
  longint unsigned          checked_edges = 0;
  longint unsigned          unknown_edges = 0;

  assign controls = {
    o_s_axis_tready,
    o_m_axis_tvalid,
    o_m_axi_awvalid,
    o_m_axi_wvalid,
    o_m_axi_bready,
    o_m_axi_arvalid,
    o_m_axi_rready,
    o_apb_pready,
    o_irq
  };

  always @(posedge i_clk) begin
    if (reset_seen) begin
      checked_edges++;
      if ($isunknown(controls) || (o_apb_pready === 1'b1 && $isunknown(o_apb_pslverr))) begin
        unknown_edges++;
        if (unknown_edges <= 10) begin
          $error("gate check: unknown control output after reset, controls %b, pslverr %b", controls,
                 o_apb_pslverr);
        end
      end
    end
    if (i_rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // The count shows that the check ran
  final begin
    if (checked_edges == 0) begin
      $error("gate check: no clock edge after reset was checked");
    end
    $display("RESULT gate_known_controls %0d edges checked after reset, %0d with an unknown control %s",
             checked_edges, unknown_edges, (checked_edges > 0 && unknown_edges == 0) ? "PASS" : "FAIL");
  end

endmodule

bind vtnr_top vtnr_gate_check u_gate_check (.*);
