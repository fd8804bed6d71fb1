// =============================================================================
// vtnr_apb_driver.svh : APB4 manager with PSLVERR check
// =============================================================================

class vtnr_apb_driver;

  virtual vtnr_apb_if vif;
  semaphore           bus;
  int unsigned        accesses    = 0;
  int unsigned        ready_limit = 1000;

  function new(virtual vtnr_apb_if vif);
    this.vif = vif;
    bus      = new(1);
  endfunction

  function void idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endfunction

  // ===========================================================================
  // Address map
  // ===========================================================================

  static function bit mapped(logic [11:0] addr);
    logic [11:0] word = {addr[11:2], 2'b00};
    if (word <= REG_SPATIAL_EDGE) return 1'b1;
    if (word >= REG_SLOT_BASE && word <= 12'h06C) return 1'b1;
    if (word >= REG_STATS) return 1'b1;
    return 1'b0;
  endfunction

  static function bit read_only(logic [11:0] addr);
    logic [11:0] word = {addr[11:2], 2'b00};
    return word inside {REG_ID, REG_VERSION, REG_STATE, REG_READ_ERR, REG_WRITE_ERR} ||
        word >= REG_STATS;
  endfunction

  static function bit expect_error(logic [11:0] addr, bit write);
    return !mapped(addr) || (write && read_only(addr));
  endfunction

  static function string direction(bit write);
    if (write) return "write";
    return "read";
  endfunction

  // ===========================================================================
  // Transfers
  // ===========================================================================

  // With align low the setup phase is driven at once, without waiting for the
  // next edge, so that it can share a cycle with a reset release.
  task transfer(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                output logic [31:0] rdata, output logic slverr, input bit align = 1'b1);
    bit          bad;
    string       kind;
    int unsigned waited;

    bus.get(1);
    if (align) @(posedge vif.clk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? wdata : 32'($urandom);
    vif.pstrb   <= write ? strb : 4'b0000;
    vif.pprot   <= 3'($urandom_range(0, 7));
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
      if (waited > ready_limit && vif.pready !== 1'b1) begin
        vtnr_tb_log::error(
            $sformatf(
            "APB %s of 0x%03h: no PREADY within %0d cycles", direction(write), addr, ready_limit));
        $display("TEST FAILED %0d errors", vtnr_tb_log::errors);
        $fatal(1, "APB access not completed");
      end
    end while (vif.pready !== 1'b1);
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    idle();
    accesses++;
    bus.put(1);

    bad  = expect_error(addr, write);
    kind = direction(write);
    if (slverr !== bad)
      vtnr_tb_log::error($sformatf(
                         "APB %s 0x%03h: PSLVERR expected %0b got %0b", kind, addr, bad, slverr));
    if (!write && bad && rdata !== 32'h0)
      vtnr_tb_log::error($sformatf(
                         "APB read of unmapped 0x%03h returned 0x%08h, expected 0", addr, rdata));
  endtask

  task write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    logic        slverr;
    transfer(1'b1, addr, data, strb, unused, slverr);
  endtask

  task read(logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    transfer(1'b0, addr, '0, '0, data, slverr);
  endtask

  task check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = 32'hFFFF_FFFF,
             string what = "");
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      vtnr_tb_log::error($sformatf(
                         "register 0x%03h %s: expected 0x%08h got 0x%08h (mask 0x%08h)",
                         addr,
                         what,
                         expected & mask,
                         data & mask,
                         mask
                         ));
  endtask

  // Reads until (data & mask) == value. Gives up with an error after
  // max_reads reads.
  task poll(logic [11:0] addr, logic [31:0] mask, logic [31:0] value, int max_reads,
            output logic [31:0] data);
    for (int i = 0; i < max_reads; i++) begin
      read(addr, data);
      if ((data & mask) == value) return;
    end
    vtnr_tb_log::error(
        $sformatf(
        "poll of 0x%03h for 0x%08h under mask 0x%08h gave up, last 0x%08h", addr, value, mask, data
        ));
  endtask

endclass
