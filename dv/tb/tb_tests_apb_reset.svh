// =============================================================================
// tb_tests_apb_reset.svh : APB transfers that meet a reset
// =============================================================================

// ===========================================================================
// Pin-level cycles
// ===========================================================================

typedef struct {
  logic        ready;
  logic        slverr;
  logic [31:0] rdata;
} apb_pins_t;

// Inputs are driven just after a rising edge and the outputs are sampled at
// the falling edge, once they have settled. The block is never enabled here,
// so the stream and memory ports must stay idle in every cycle.
task automatic apb_pin_cycle(string what, bit reset_low, bit select, bit enable, bit write,
                             logic [11:0] addr, logic [31:0] data, output apb_pins_t pins);
  rst_n          <= !reset_low;
  apb_if.psel    <= select;
  apb_if.penable <= enable;
  apb_if.pwrite  <= select && write;
  apb_if.paddr   <= select ? addr : 12'h0;
  apb_if.pwdata  <= (select && write) ? data : 32'h0;
  apb_if.pstrb   <= (select && write) ? 4'hF : 4'h0;
  apb_if.pprot   <= 3'b000;
  @(negedge clk);

  pins.ready  = apb_if.pready;
  pins.slverr = apb_if.pslverr;
  pins.rdata  = apb_if.prdata;
  if (s_if.tready !== 1'b0 || m_if.tvalid !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 ||
      arvalid !== 1'b0 || irq !== 1'b0)
    vtnr_tb_log::error($sformatf(
                       {
                         "%s, cycle %0d, reset %0b: input TREADY %b, output TVALID %b, ",
                         "AWVALID %b, WVALID %b, ARVALID %b, interrupt %b, all expected 0"
                       },
                       what,
                       s_if.cycle,
                       reset_low,
                       s_if.tready,
                       m_if.tvalid,
                       awvalid,
                       wvalid,
                       arvalid,
                       irq
                       ));
  @(posedge clk);
endtask

task automatic apb_idle_cycles(string what, bit reset_low, int unsigned cycles);
  apb_pins_t pins;
  repeat (cycles) apb_pin_cycle(what, reset_low, 1'b0, 1'b0, 1'b0, 12'h0, 32'h0, pins);
endtask

// The testbench's own view of the registers follows every reset.
task automatic apb_reset_enter(string what);
  apb_pins_t pins;
  apb_pin_cycle(what, 1'b1, 1'b0, 1'b0, 1'b0, 12'h0, 32'h0, pins);
  model.reset();
  monitor.reset();
endtask

function automatic void apb_check_access(string what, apb_pins_t pins, bit write, bit fail,
                                         logic [31:0] read_value);
  logic [31:0] expected = fail ? 32'h0 : read_value;
  if (pins.ready !== 1'b1)
    vtnr_tb_log::error(
        $sformatf(
        "%s, cycle %0d: PREADY expected 1 got %b in the access phase", what, s_if.cycle, pins.ready
        ));
  if (pins.slverr !== fail)
    vtnr_tb_log::error($sformatf(
                       "%s, cycle %0d: PSLVERR expected %0b got %b in the access phase",
                       what,
                       s_if.cycle,
                       fail,
                       pins.slverr
                       ));
  if (!write && pins.rdata !== expected)
    vtnr_tb_log::error($sformatf(
                       "%s, cycle %0d: PRDATA expected 0x%08h got 0x%08h in the access phase",
                       what,
                       s_if.cycle,
                       expected,
                       pins.rdata
                       ));
endfunction

// ===========================================================================
// Register read-back
// ===========================================================================

// Reset values of section 4.2, with IRQ_ENABLE given by the caller
task automatic apb_check_registers(string what, logic [31:0] irq_enable_value = 32'h0);
  logic [11:0] rw_regs[$] = '{
      REG_SIZE,
      REG_FORMAT,
      REG_FILTER,
      REG_BLEND,
      REG_SPATIAL,
      REG_SPATIAL_EDGE
  };
  logic [31:0] resets[$] = '{
      32'h0040_0040,
      32'h0015_1010,
      32'h0008_8030,
      32'h0000_0100,
      32'h0100_0000,
      32'h0040_0020
  };
  string label = {what, ", read back"};

  apb.check(REG_ID, ID_VALUE, 32'hFFFF_FFFF, {label, " ID"});
  apb.check(REG_VERSION, VERSION_VALUE, 32'hFFFF_FFFF, {label, " VERSION"});
  apb.check(REG_CTRL, 32'h0, 32'hFFFF_FFFF, {label, " CTRL"});
  apb.check(REG_STATUS, 32'h0, 32'hFFFF_FFFF, {label, " STATUS"});
  apb.check(REG_IRQ_ENABLE, irq_enable_value, 32'hFFFF_FFFF, {label, " IRQ_ENABLE"});
  apb.check(REG_STATE, 32'h0, 32'hFFFF_FFFF, {label, " STATE"});
  apb.check(REG_READ_ERR, 32'h0, 32'hFFFF_FFFF, {label, " READ_ERR"});
  apb.check(REG_WRITE_ERR, 32'h0, 32'hFFFF_FFFF, {label, " WRITE_ERR"});
  foreach (rw_regs[i]) apb.check(rw_regs[i], resets[i], 32'hFFFF_FFFF, label);
  for (int i = 0; i < 2 * NUM_SLOTS; i++)
    apb.check(REG_SLOT_BASE + 12'(4 * i), 32'h0, 32'hFFFF_FFFF, {label, " slot base"});
endtask

// ===========================================================================
// Cases
// ===========================================================================

// Reset is first sampled low in the access phase, then held three more cycles.
task automatic apb_case_reset_in_access(string what);
  apb_pins_t pins;

  apb_idle_cycles(what, 1'b0, 5);
  apb_pin_cycle(what, 1'b0, 1'b1, 1'b0, 1'b1, REG_IRQ_ENABLE, 32'hAA, pins);
  apb_pin_cycle(what, 1'b1, 1'b1, 1'b1, 1'b1, REG_IRQ_ENABLE, 32'hAA, pins);
  apb_check_access(what, pins, 1'b1, 1'b1, 32'h0);
  model.reset();
  monitor.reset();
  apb_idle_cycles(what, 1'b1, 3);
  apb_idle_cycles(what, 1'b0, 10);
  apb_check_registers(what);
endtask

// Both phases in reset. The access phase is the last cycle of reset, and the
// setup phase follows lead cycles of reset (none: the first one).
task automatic apb_case_both_in_reset(string what, bit write, logic [11:0] addr, logic [31:0] data,
                                      int unsigned lead);
  apb_pins_t pins;

  apb_idle_cycles(what, 1'b0, 5);
  if (lead > 0) begin
    apb_reset_enter(what);
    apb_idle_cycles(what, 1'b1, lead - 1);
  end
  apb_pin_cycle(what, 1'b1, 1'b1, 1'b0, write, addr, data, pins);
  model.reset();
  monitor.reset();
  apb_pin_cycle(what, 1'b1, 1'b1, 1'b1, write, addr, data, pins);
  apb_check_access(what, pins, write, 1'b1, 32'h0);
  apb_idle_cycles(what, 1'b0, 10);
  apb_check_registers(what);
endtask

// Setup phase in the last cycle of reset, access phase in the first after it
task automatic apb_case_setup_in_reset(string what, bit write, logic [11:0] addr,
                                       logic [31:0] data);
  apb_pins_t pins;

  apb_idle_cycles(what, 1'b0, 5);
  apb_reset_enter(what);
  apb_idle_cycles(what, 1'b1, 2);
  apb_pin_cycle(what, 1'b1, 1'b1, 1'b0, write, addr, data, pins);
  apb_pin_cycle(what, 1'b0, 1'b1, 1'b1, write, addr, data, pins);
  apb_check_access(what, pins, write, 1'b1, 32'h0);
  apb_idle_cycles(what, 1'b0, 10);
  apb_check_registers(what);
endtask

// Setup phase in the first cycle after reset
task automatic apb_case_first_after_reset(string what, bit write, logic [11:0] addr,
                                          logic [31:0] data, logic [31:0] read_value,
                                          logic [31:0] irq_enable_value);
  apb_pins_t pins;

  apb_idle_cycles(what, 1'b0, 5);
  apb_reset_enter(what);
  apb_idle_cycles(what, 1'b1, 2);
  apb_pin_cycle(what, 1'b0, 1'b1, 1'b0, write, addr, data, pins);
  apb_pin_cycle(what, 1'b0, 1'b1, 1'b1, write, addr, data, pins);
  apb_check_access(what, pins, write, 1'b0, read_value);
  apb_idle_cycles(what, 1'b0, 10);
  apb_check_registers(what, irq_enable_value);
endtask

// ===========================================================================
// Test
// ===========================================================================

task automatic test_apb_reset_phases();
  expect_frames = 1'b0;
  expect_active = 1'b0;
  reset_block(10);
  apb.idle();
  apb_idle_cycles("settle", 1'b0, 10);
  apb_check_registers("after the first reset");

  apb_case_reset_in_access("case 1, IRQ_ENABLE write, reset in the access phase");
  apb_case_both_in_reset("case 2, CTRL write, both phases in a two-cycle reset", 1'b1, REG_CTRL,
                         CTRL_ENABLE | CTRL_COMMIT, 0);
  apb_case_both_in_reset("case 2, CTRL write, both phases at the end of reset", 1'b1, REG_CTRL,
                         CTRL_ENABLE | CTRL_COMMIT, 3);
  apb_case_both_in_reset("case 3, ID read, both phases in a two-cycle reset", 1'b0, REG_ID, 32'h0,
                         0);
  apb_case_both_in_reset("case 3, ID read, both phases at the end of reset", 1'b0, REG_ID, 32'h0,
                         3);
  apb_case_setup_in_reset("case 4, IRQ_ENABLE write, setup in the last cycle of reset", 1'b1,
                          REG_IRQ_ENABLE, 32'hAA);
  apb_case_setup_in_reset("case 4, ID read, setup in the last cycle of reset", 1'b0, REG_ID, 32'h0);
  apb_case_first_after_reset("case 5, IRQ_ENABLE write, setup in the first cycle after reset", 1'b1,
                             REG_IRQ_ENABLE, 32'hAA, 32'h0, 32'hAA);
  apb_case_first_after_reset("case 5, ID read, setup in the first cycle after reset", 1'b0, REG_ID,
                             32'h0, ID_VALUE, 32'h0);

  vtnr_tb_log::info($sformatf("APB reset cases done, %0d errors", vtnr_tb_log::errors));
endtask

// ===========================================================================
// Dispatch
// ===========================================================================

task automatic run_apb_reset_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "apb_reset_phases": test_apb_reset_phases();
    default:            known = 1'b0;
  endcase
endtask
