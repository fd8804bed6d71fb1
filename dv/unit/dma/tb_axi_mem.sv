// =============================================================================
// tb_axi_mem.sv : self-test of the AXI4 DRAM model
// =============================================================================

module tb_axi_mem;

  localparam int ID_W = 4;
  localparam int ADDR_W = 40;
  localparam int DATA_W = 256;
  localparam int WATCHDOG = 200000;
  localparam int IDLE_LIMIT = 50000;
  localparam int MAX_ERRORS = 1000;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;

  logic [    ID_W-1:0] awid;
  logic [  ADDR_W-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awvalid = 1'b0;
  logic                awready;
  logic [  DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                wlast;
  logic                wvalid = 1'b0;
  logic                wready;
  logic [    ID_W-1:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready = 1'b0;
  logic [    ID_W-1:0] arid;
  logic [  ADDR_W-1:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arvalid = 1'b0;
  logic                arready;
  logic [    ID_W-1:0] rid;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready = 1'b0;

  vtnr_axi_mem #(
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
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

  always #5 clk = ~clk;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned     len;
    logic [1:0]      resp;
  } burst_t;

  int unsigned                seed;
  int unsigned                errors = 0;
  longint unsigned            cycles = 0;
  burst_t                     reads_open     [ID_W**2] [$];
  burst_t                     writes_open    [ID_W**2] [$];
  int unsigned                read_beat      [ID_W**2];
  int unsigned                reads_done;
  int unsigned                writes_done;
  bit                         saw_interleave;
  logic            [ID_W-1:0] last_rid;
  bit                         last_mid_burst;

  function automatic logic [DATA_W-1:0] pattern(longint unsigned addr);
    logic [DATA_W-1:0] word;
    for (int i = 0; i < DATA_W / 32; i++) word[i*32+:32] = 32'(addr) ^ (32'h9E37_0000 + i);
    return word;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 10) $display("ERROR seed %0d cycle %0d: %s", seed, cycles, what);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED %0d errors, stopped at cycle %0d", errors, cycles);
      $fatal(1, "error limit reached");
    end
  endfunction

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED %0d errors, watchdog: run not finished after %0d cycles, seed %0d",
               errors, WATCHDOG, seed);
      $fatal(1, "cycle watchdog expired");
    end
  end

  // ===========================================================================
  // Response checkers
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      if (reads_open[rid].size() == 0) begin
        fail($sformatf("R beat on ID %0d with no burst open", rid));
      end else begin
        burst_t burst;
        longint unsigned addr;
        bit expect_last;
        burst       = reads_open[rid][0];
        addr        = burst.addr + longint'(read_beat[rid]) * 32;
        expect_last = (read_beat[rid] == burst.len);
        if (rdata !== pattern(addr))
          fail($sformatf("R ID %0d addr 0x%0h data mismatch", rid, addr));
        if (rresp !== burst.resp)
          fail($sformatf("R ID %0d addr 0x%0h resp %0d, expected %0d", rid, addr, rresp, burst.resp
               ));
        if (rlast !== expect_last)
          fail($sformatf("R ID %0d addr 0x%0h last %0b, expected %0b", rid, addr, rlast, expect_last
               ));
        if (last_mid_burst && rid != last_rid) saw_interleave = 1'b1;
        last_rid       = rid;
        last_mid_burst = !rlast;
        read_beat[rid]++;
        if (expect_last) begin
          void'(reads_open[rid].pop_front());
          read_beat[rid] = 0;
          reads_done++;
        end
      end
    end

    if (rst_n && bvalid && bready) begin
      if (writes_open[bid].size() == 0) begin
        fail($sformatf("B on ID %0d with no burst open", bid));
      end else begin
        burst_t burst;
        burst = writes_open[bid].pop_front();
        if (bresp !== burst.resp)
          fail($sformatf(
               "B ID %0d addr 0x%0h resp %0d, expected %0d", bid, burst.addr, bresp, burst.resp));
        writes_done++;
      end
    end
  end

  // ===========================================================================
  // Manager tasks
  // ===========================================================================

  typedef struct {
    logic [DATA_W-1:0] data;
    logic              last;
  } wbeat_t;

  burst_t ar_queue[$];
  burst_t aw_queue[$];
  wbeat_t w_queue [$];

  function automatic void send_ar(logic [ID_W-1:0] id, longint unsigned addr, int unsigned len,
                                  logic [1:0] resp);
    burst_t burst;
    burst.id   = id;
    burst.addr = addr;
    burst.len  = len;
    burst.resp = resp;
    reads_open[id].push_back(burst);
    ar_queue.push_back(burst);
  endfunction

  function automatic void send_write(logic [ID_W-1:0] id, longint unsigned addr, int unsigned len,
                                     logic [1:0] resp);
    burst_t burst;
    burst.id   = id;
    burst.addr = addr;
    burst.len  = len;
    burst.resp = resp;
    writes_open[id].push_back(burst);
    aw_queue.push_back(burst);
    for (int beat = 0; beat <= int'(len); beat++)
    w_queue.push_back('{data: pattern(addr + longint'(beat) * 32), last: beat == int'(len)});
  endfunction

  // channel drivers
  logic [2:0] next_arsize = 3'd5;

  always @(posedge clk) begin
    if (!arvalid || arready) begin
      if (rst_n && ar_queue.size() > 0) begin
        burst_t burst;
        burst = ar_queue.pop_front();
        arid    <= burst.id;
        araddr  <= ADDR_W'(burst.addr);
        arlen   <= 8'(burst.len);
        arsize  <= next_arsize;
        arburst <= 2'b01;
        arvalid <= 1'b1;
      end else begin
        arvalid <= 1'b0;
      end
    end

    // W follows AW by at least one cycle, so it is decided before AW
    if (!wvalid || wready) begin
      if (rst_n && w_queue.size() > 0 && w_queue.size() > w_owed_after_aw()) begin
        wbeat_t beat;
        beat = w_queue.pop_front();
        wdata  <= beat.data;
        wstrb  <= '1;
        wlast  <= beat.last;
        wvalid <= 1'b1;
      end else begin
        wvalid <= 1'b0;
      end
    end

    if (!awvalid || awready) begin
      if (rst_n && aw_queue.size() > 0) begin
        burst_t burst;
        burst = aw_queue.pop_front();
        awid    <= burst.id;
        awaddr  <= ADDR_W'(burst.addr);
        awlen   <= 8'(burst.len);
        awsize  <= 3'd5;
        awburst <= 2'b01;
        awvalid <= 1'b1;
      end else begin
        awvalid <= 1'b0;
      end
    end
  end

  function automatic int unsigned w_owed_after_aw();
    int unsigned owed = 0;
    foreach (aw_queue[i]) owed += aw_queue[i].len + 1;
    if (awvalid) owed += int'(awlen) + 1;
    return owed;
  endfunction

  task automatic wait_idle();
    int guard = 0;
    while (!all_closed() || ar_queue.size() > 0 || aw_queue.size() > 0 || w_queue.size() > 0) begin
      @(posedge clk);
      if (++guard > IDLE_LIMIT) begin
        fail($sformatf(
             "not idle after %0d cycles: bursts open %0b, %0d AR, %0d AW and %0d W queued",
             IDLE_LIMIT,
             !all_closed(),
             ar_queue.size(),
             aw_queue.size(),
             w_queue.size()
             ));
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic bit all_closed();
    for (int i = 0; i < ID_W ** 2; i++)
    if (reads_open[i].size() != 0 || writes_open[i].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  localparam longint unsigned BASE = 40'h12_3400_0000;

  initial begin
    int unsigned expected_breaks;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    repeat (4) @(posedge clk);
    rst_n  <= 1'b1;
    rready <= 1'b1;
    bready <= 1'b1;

    // backdoor
    u_mem.write_word(BASE, pattern(BASE));
    if (u_mem.read_word(BASE) !== pattern(BASE)) fail("backdoor read after write");
    if (u_mem.read_word(BASE + 32'h100) !== '0) fail("unwritten word not zero");

    // random writes then reads, stalls and reordering on
    u_mem.set_read_latency(30);
    u_mem.set_ready_percent(70, 70, 70);
    u_mem.set_resp_gap_percent(20, 20);
    u_mem.set_reorder(1'b1);
    u_mem.add_error_range(1'b0, BASE + 32'h4000, BASE + 32'h4020, 2'b10);
    u_mem.add_error_range(1'b1, BASE + 32'h9000, BASE + 32'h9100, 2'b11);

    for (int i = 0; i < 64; i++) send_write(4'(i % 3), BASE + longint'(i) * 512, 15, 2'b00);
    send_write(4'd2, BASE + 32'h9000, 3, 2'b11);
    wait_idle();
    if (u_mem.read_word(BASE + 32'h9000) !== '0) fail("failed write changed memory");

    for (int i = 0; i < 64; i++) begin
      longint unsigned addr;
      logic [1:0] resp;
      addr = BASE + longint'($urandom_range(0, 255)) * 128;
      resp = (addr < BASE + 32'h4020 && addr + 128 > BASE + 32'h4000) ? 2'b10 : 2'b00;
      send_ar(4'($urandom_range(0, 5)), addr, 3, resp);
    end
    wait_idle();
    if (!saw_interleave) fail("no interleaving across IDs was seen with reordering on");
    if (u_mem.max_reads_outstanding() < 2) fail("read bursts were not overlapped");

    // deliberate manager rule breaks, each counted once
    expected_breaks = 0;
    if (u_mem.protocol_errors() != 0)
      fail($sformatf("%0d protocol errors on legal traffic", u_mem.protocol_errors()));
    next_arsize = 3'd4;
    send_ar(4'd7, BASE + 32'hFE0, 1, 2'b00);
    repeat (2) @(posedge clk);
    next_arsize = 3'd5;
    expected_breaks += 2;
    wait_idle();
    u_mem.clear_error_ranges();

    // reset drops everything in flight
    u_mem.set_read_latency(200);
    send_ar(4'd1, BASE, 7, 2'b00);
    repeat (10) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (rvalid || bvalid || arready || awready || wready) fail("valid or ready high in reset");
    rst_n <= 1'b1;
    for (int i = 0; i < ID_W ** 2; i++) begin
      reads_open[i].delete();
      read_beat[i] = 0;
    end
    repeat (300) @(posedge clk);

    // write data ahead of its address waits in the memory for the address
    begin
      burst_t burst;
      burst = '{id: 4'd1, addr: BASE + 32'h2000, len: 1, resp: 2'b00};
      w_queue.push_back('{data: pattern(burst.addr), last: 1'b0});
      w_queue.push_back('{data: pattern(burst.addr + 32), last: 1'b1});
      repeat (20) @(posedge clk);
      if (u_mem.write_beats_waiting() != 2)
        fail($sformatf(
             "%0d write beats held ahead of their address, expected 2", u_mem.write_beats_waiting()
             ));
      writes_open[burst.id].push_back(burst);
      aw_queue.push_back(burst);
      wait_idle();
      if (u_mem.read_word(burst.addr + 32) !== pattern(burst.addr + 32))
        fail("write whose data led its address did not land");
    end

    if (u_mem.protocol_errors() != expected_breaks)
      fail($sformatf("protocol errors %0d, expected %0d", u_mem.protocol_errors(), expected_breaks
           ));

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
