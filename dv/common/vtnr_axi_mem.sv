// =============================================================================
// vtnr_axi_mem.sv : sparse AXI4 DRAM model with protocol checks
// =============================================================================

module vtnr_axi_mem #(
    parameter int ID_W   = 4,
    parameter int ADDR_W = 40,
    parameter int DATA_W = 256
) (
    input logic clk,
    input logic rst_n,

    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic              awvalid,
    output logic              awready,

    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    output logic                wready,

    output logic [ID_W-1:0] bid,
    output logic [     1:0] bresp,
    output logic            bvalid,
    input  logic            bready,

    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic              arvalid,
    output logic              arready,

    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              rvalid,
    input  logic              rready
);

  // ===========================================================================
  // Types and state
  // ===========================================================================

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam logic [2:0] FULL_SIZE = 3'(BEAT_SHIFT);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam longint unsigned PAGE_BYTES = 4096;

  typedef struct {
    int unsigned     serial;
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned ready_cycle;
    logic [1:0]      resp;
    int              fault;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    logic                last;
  } wbeat_t;

  typedef struct {
    bit              is_write;
    longint unsigned lo;
    longint unsigned hi;
    logic [1:0]      resp;
  } err_range_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint unsigned ready_cycle;
    int unsigned     serial;
  } bresp_t;

  // Data effects of a failed write burst
  localparam int DATA_DROPPED = 0;
  localparam int DATA_GARBLED = 1;
  localparam int DATA_GARBLED_WHOLE = 2;

  // One chosen write burst: the nth burst, counted from 1, whose beats meet
  // [lo, hi) fails with resp and the given data effect.
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     nth;
    logic [1:0]      resp;
    int              effect;
    int unsigned     seen;
  } burst_fault_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    logic [1:0]      resp;
    int              effect;
    longint unsigned cycle;
  } fault_hit_t;

  logic            [  DATA_W-1:0] mem                       [longint unsigned];
  err_range_t                     err_ranges                [$];
  burst_fault_t                   burst_faults              [$];
  fault_hit_t                     fault_hits                [$];
  logic            [         7:0] garble_byte = 8'hA5;

  burst_t                         rd_bursts                 [$];
  burst_t                         aw_waiting                [$];
  wbeat_t                         w_beats                   [$];
  bresp_t                         b_pending                 [$];

  int                             read_latency = 20;
  int                             ar_ready_percent = 100;
  int                             aw_ready_percent = 100;
  int                             w_ready_percent = 100;
  int                             r_gap_percent = 0;
  int                             b_gap_percent = 0;
  bit                             reorder = 1'b0;
  bit                             beat_errors = 1'b0;

  // Write modes, set by +mem_wmode: 0 readies independent of each other,
  // 1 AWREADY only once the burst's WVALID has been seen, 2 WREADY only once
  // the burst's AWVALID has been seen, 3 AWREADY only once every beat of the
  // burst has been taken.
  int                             write_mode = 0;
  longint unsigned                aw_taken = 0;
  longint unsigned                w_bursts_taken = 0;
  bit                             w_in_burst = 1'b0;
  int unsigned                    aw_after_data = 0;

  int unsigned                    rule_breaks = 0;
  int unsigned                    reads_open = 0;
  int unsigned                    writes_open = 0;
  int unsigned                    reads_open_max = 0;
  int unsigned                    writes_open_max = 0;
  int unsigned                    next_serial = 0;
  longint unsigned                cycle = 0;
  int unsigned                    rng_state = 32'h1234_5678;

  // registered channel outputs
  logic                           awready_q = 1'b0;
  logic                           wready_q = 1'b0;
  logic                           arready_q = 1'b0;

  logic                           rvalid_q = 1'b0;
  logic            [    ID_W-1:0] rid_q;
  logic            [  DATA_W-1:0] rdata_q;
  logic            [         1:0] rresp_q;
  logic                           rlast_q;
  int unsigned                    r_serial_q;
  int unsigned                    r_current = 0;
  bit                             r_current_open = 1'b0;

  logic                           bvalid_q = 1'b0;
  logic            [    ID_W-1:0] bid_q;
  logic            [         1:0] bresp_q;

  // previous cycle, for the stability checks
  logic                           aw_stalled_q = 1'b0;
  logic                           w_stalled_q = 1'b0;
  logic                           ar_stalled_q = 1'b0;
  logic            [    ID_W-1:0] awid_q;
  logic            [  ADDR_W-1:0] awaddr_q;
  logic            [         7:0] awlen_q;
  logic            [         2:0] awsize_q;
  logic            [         1:0] awburst_q;
  logic            [  DATA_W-1:0] wdata_q;
  logic            [DATA_W/8-1:0] wstrb_q;
  logic                           wlast_q;
  logic            [    ID_W-1:0] arid_q;
  logic            [  ADDR_W-1:0] araddr_q;
  logic            [         7:0] arlen_q;
  logic            [         2:0] arsize_q;
  logic            [         1:0] arburst_q;

  // The state above is updated with blocking assignments, so the ports are
  // driven from copies taken with nonblocking ones to avoid a race with the
  // manager sampling the same edge.
  logic                           awready_r = 1'b0;
  logic                           wready_r = 1'b0;
  logic                           arready_r = 1'b0;
  logic                           rvalid_r = 1'b0;
  logic            [    ID_W-1:0] rid_r;
  logic            [  DATA_W-1:0] rdata_r;
  logic            [         1:0] rresp_r;
  logic                           rlast_r;
  logic                           bvalid_r = 1'b0;
  logic            [    ID_W-1:0] bid_r;
  logic            [         1:0] bresp_r;

  assign awready = rst_n && awready_r;
  assign wready  = rst_n && wready_r;
  assign arready = rst_n && arready_r;
  assign rvalid  = rst_n && rvalid_r;
  assign rid     = rid_r;
  assign rdata   = rdata_r;
  assign rresp   = rresp_r;
  assign rlast   = rlast_r;
  assign bvalid  = rst_n && bvalid_r;
  assign bid     = bid_r;
  assign bresp   = bresp_r;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = (seed * 32'h9E37_79B9) ^ 32'hA5A5_1F2D;
    if (rng_state == 0) rng_state = 32'h1234_5678;
    if (!$value$plusargs("mem_wmode=%d", write_mode)) write_mode = 0;
    if (write_mode < 0 || write_mode > 3) $fatal(1, "+mem_wmode=%0d is not 0 to 3", write_mode);
    if (write_mode != 0) $display("memory write mode %0d", write_mode);
    fault_plusargs();
  end

  // ===========================================================================
  // Configuration and backdoor
  // ===========================================================================

  function automatic void set_read_latency(int cycles);
    read_latency = (cycles < 1) ? 1 : cycles;
  endfunction

  function automatic void set_ready_percent(int ar, int aw, int w);
    ar_ready_percent = ar;
    aw_ready_percent = aw;
    w_ready_percent  = w;
  endfunction

  function automatic void set_resp_gap_percent(int r, int b);
    r_gap_percent = r;
    b_gap_percent = b;
  endfunction

  function automatic void set_reorder(bit en);
    reorder = en;
  endfunction

  // Optional mode in which a failing read burst answers its error only on the
  // beats that overlap an error range, and OKAY on the others.
  function automatic void set_read_errors_per_beat(bit en);
    beat_errors = en;
  endfunction

  function automatic void add_error_range(bit is_write, longint unsigned lo, longint unsigned hi,
                                          logic [1:0] resp);
    err_range_t range;
    range.is_write = is_write;
    range.lo       = lo;
    range.hi       = hi;
    range.resp     = resp;
    err_ranges.push_back(range);
  endfunction

  function automatic void clear_error_ranges();
    err_ranges.delete();
  endfunction

  // Fails the nth write burst, counted from 1, whose beats meet [lo, hi).
  // Earlier and later bursts to the same bytes succeed.
  function automatic void add_burst_fault(longint unsigned lo, longint unsigned hi,
                                          int unsigned nth, logic [1:0] resp, int effect);
    burst_fault_t fault;
    if (nth == 0) $fatal(1, "burst fault at [0x%0h, 0x%0h): bursts count from 1", lo, hi);
    if (!resp[1])
      $fatal(1, "burst fault at [0x%0h, 0x%0h): response %0d is not an error", lo, hi, resp);
    if (effect < DATA_DROPPED || effect > DATA_GARBLED_WHOLE)
      $fatal(1, "burst fault data effect %0d is not 0 to 2", effect);
    fault.lo     = lo;
    fault.hi     = hi;
    fault.nth    = nth;
    fault.resp   = resp;
    fault.effect = effect;
    fault.seen   = 0;
    burst_faults.push_back(fault);
  endfunction

  function automatic void clear_burst_faults();
    burst_faults.delete();
    fault_hits.delete();
  endfunction

  function automatic void set_garble_byte(logic [7:0] value);
    garble_byte = value;
  endfunction

  // write bursts failed by a burst fault so far
  function automatic int unsigned burst_faults_hit();
    return fault_hits.size();
  endfunction

  function automatic void burst_fault_hit(int index, output longint unsigned addr,
                                          output int unsigned len, output logic [1:0] resp);
    addr = fault_hits[index].addr;
    len  = fault_hits[index].len;
    resp = fault_hits[index].resp;
  endfunction

  // bursts seen so far by burst fault index
  function automatic int unsigned burst_fault_seen(int index);
    return burst_faults[index].seen;
  endfunction

  // +mem_wfail_lo=<hex> +mem_wfail_hi=<hex> [+mem_wfail_nth=<n>]
  // [+mem_wfail_resp=2|3] [+mem_wfail_data=0|1|2]
  function automatic void fault_plusargs();
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     nth = 1;
    int              resp = 2;
    int              effect = DATA_DROPPED;
    if (!$value$plusargs("mem_wfail_lo=%h", lo)) return;
    if (!$value$plusargs("mem_wfail_hi=%h", hi)) hi = lo + BEAT_BYTES;
    void'($value$plusargs("mem_wfail_nth=%d", nth));
    void'($value$plusargs("mem_wfail_resp=%d", resp));
    void'($value$plusargs("mem_wfail_data=%d", effect));
    add_burst_fault(lo, hi, nth, 2'(resp), effect);
    $display("memory fails write burst %0d at [0x%0h, 0x%0h) with %0d, data effect %0d", nth, lo,
             hi, resp, effect);
  endfunction

  function automatic void write_word(longint unsigned addr, logic [DATA_W-1:0] data);
    mem[addr>>BEAT_SHIFT] = data;
  endfunction

  function automatic logic [DATA_W-1:0] read_word(longint unsigned addr);
    if (mem.exists(addr >> BEAT_SHIFT)) return mem[addr>>BEAT_SHIFT];
    return '0;
  endfunction

  function automatic int unsigned protocol_errors();
    return rule_breaks;
  endfunction

  function automatic int unsigned max_reads_outstanding();
    return reads_open_max;
  endfunction

  function automatic int unsigned max_writes_outstanding();
    return writes_open_max;
  endfunction

  function automatic int unsigned reads_outstanding();
    return reads_open;
  endfunction

  function automatic int unsigned writes_outstanding();
    return writes_open;
  endfunction

  // write beats taken that wait for their address
  function automatic int unsigned write_beats_waiting();
    return w_beats.size();
  endfunction

  function automatic int write_mode_of();
    return write_mode;
  endfunction

  function automatic int unsigned addresses_after_data();
    return aw_after_data;
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return int'(rand32() % 100) < percent;
  endfunction

  function automatic void rule_break(string what);
    rule_breaks++;
    $display("%0t %m: protocol error: %s", $time, what);
  endfunction

  function automatic logic [1:0] range_resp(bit is_write, longint unsigned addr, int unsigned len);
    longint unsigned last_byte = addr + (longint'(len) + 1) * BEAT_BYTES;
    foreach (err_ranges[i]) begin
      if (err_ranges[i].is_write == is_write && addr < err_ranges[i].hi &&
          last_byte > err_ranges[i].lo)
        return err_ranges[i].resp;
    end
    return 2'b00;
  endfunction

  function automatic void check_burst(string chan, longint unsigned addr, int unsigned len,
                                      logic [2:0] size, logic [1:0] burst);
    if (size != FULL_SIZE)
      rule_break($sformatf("%s size %0d, expected %0d", chan, size, FULL_SIZE));
    if (burst != BURST_INCR) rule_break($sformatf("%s burst type %0d is not INCR", chan, burst));
    if (addr % longint'(BEAT_BYTES) != 0)
      rule_break($sformatf("%s address 0x%0h not aligned", chan, addr));
    if ((addr % PAGE_BYTES) + (longint'(len) + 1) * BEAT_BYTES > PAGE_BYTES)
      rule_break($sformatf("%s burst 0x%0h len %0d crosses 4 KB", chan, addr, len));
  endfunction

  function automatic void drop_all();
    rd_bursts.delete();
    aw_waiting.delete();
    w_beats.delete();
    b_pending.delete();
    reads_open     = 0;
    writes_open    = 0;
    rvalid_q       = 1'b0;
    bvalid_q       = 1'b0;
    awready_q      = 1'b0;
    wready_q       = 1'b0;
    arready_q      = 1'b0;
    aw_stalled_q   = 1'b0;
    w_stalled_q    = 1'b0;
    ar_stalled_q   = 1'b0;
    r_current_open = 1'b0;
    aw_taken       = 0;
    w_bursts_taken = 0;
    w_in_burst     = 1'b0;
  endfunction

  // ===========================================================================
  // Manager-side checks
  // ===========================================================================

  function automatic void check_stable();
    if (aw_stalled_q) begin
      if (!awvalid) rule_break("AWVALID dropped before AWREADY");
      else if (awid !== awid_q || awaddr !== awaddr_q || awlen !== awlen_q ||
               awsize !== awsize_q || awburst !== awburst_q)
        rule_break("AW payload changed while stalled");
    end
    if (w_stalled_q) begin
      if (!wvalid) rule_break("WVALID dropped before WREADY");
      else if (wdata !== wdata_q || wstrb !== wstrb_q || wlast !== wlast_q)
        rule_break("W payload changed while stalled");
    end
    if (ar_stalled_q) begin
      if (!arvalid) rule_break("ARVALID dropped before ARREADY");
      else if (arid !== arid_q || araddr !== araddr_q || arlen !== arlen_q ||
               arsize !== arsize_q || arburst !== arburst_q)
        rule_break("AR payload changed while stalled");
    end

    aw_stalled_q = awvalid && !awready;
    w_stalled_q  = wvalid && !wready;
    ar_stalled_q = arvalid && !arready;
    awid_q    = awid;
    awaddr_q  = awaddr;
    awlen_q   = awlen;
    awsize_q  = awsize;
    awburst_q = awburst;
    wdata_q   = wdata;
    wstrb_q   = wstrb;
    wlast_q   = wlast;
    arid_q    = arid;
    araddr_q  = araddr;
    arlen_q   = arlen;
    arsize_q  = arsize;
    arburst_q = arburst;
  endfunction

  // ===========================================================================
  // Write channels
  // ===========================================================================

  function automatic int unsigned beats_owed();
    int unsigned owed = 0;
    foreach (aw_waiting[i]) owed += aw_waiting[i].len + 1 - aw_waiting[i].beat;
    return owed;
  endfunction

  // The next address to be taken belongs to burst aw_taken and the data on W
  // to burst w_bursts_taken, because both channels carry bursts in one order.
  function automatic bit aw_allowed();
    longint unsigned w_seen;
    case (write_mode)
      1: begin
        w_seen = w_bursts_taken + ((w_in_burst || (wvalid && !wready)) ? 1 : 0);
        return aw_taken < w_seen;
      end
      3: return aw_taken < w_bursts_taken;
      default: return 1'b1;
    endcase
  endfunction

  function automatic bit w_allowed();
    longint unsigned aw_seen;
    if (write_mode != 2) return 1'b1;
    aw_seen = aw_taken + ((awvalid && !awready) ? 1 : 0);
    return w_bursts_taken < aw_seen;
  endfunction

  // The first fault whose count reaches its nth burst decides, and every
  // fault that the burst meets counts it.
  function automatic int burst_fault_of(longint unsigned addr, int unsigned len);
    longint unsigned last_byte = addr + (longint'(len) + 1) * BEAT_BYTES;
    int              chosen = -1;
    foreach (burst_faults[i]) begin
      if (addr < burst_faults[i].hi && last_byte > burst_faults[i].lo) begin
        burst_faults[i].seen++;
        if (burst_faults[i].seen == burst_faults[i].nth && chosen < 0) chosen = i;
      end
    end
    return chosen;
  endfunction

  function automatic void write_beat(burst_t burst, wbeat_t beat);
    longint unsigned index = (burst.addr >> BEAT_SHIFT) + longint'(burst.beat);
    logic [DATA_W-1:0] word;
    if (burst.fault >= 0) begin
      if (burst_faults[burst.fault].effect == DATA_DROPPED) return;
      word = mem.exists(index) ? mem[index] : '0;
      for (int b = 0; b < BEAT_BYTES; b++)
      if (beat.strb[b] || burst_faults[burst.fault].effect == DATA_GARBLED_WHOLE)
        word[b*8+:8] = garble_byte;
      mem[index] = word;
      return;
    end
    if (burst.resp[1]) return;
    word = mem.exists(index) ? mem[index] : '0;
    for (int b = 0; b < BEAT_BYTES; b++) if (beat.strb[b]) word[b*8+:8] = beat.data[b*8+:8];
    mem[index] = word;
  endfunction

  function automatic void take_write_data();
    while (aw_waiting.size() > 0 && w_beats.size() > 0) begin
      wbeat_t beat = w_beats.pop_front();
      bit     final_beat = (aw_waiting[0].beat == aw_waiting[0].len);
      if (beat.last && !final_beat)
        rule_break($sformatf(
                   "WLAST on beat %0d of %0d, burst 0x%0h",
                   aw_waiting[0].beat,
                   aw_waiting[0].len + 1,
                   aw_waiting[0].addr
                   ));
      if (!beat.last && final_beat)
        rule_break($sformatf("WLAST missing on last beat, burst 0x%0h", aw_waiting[0].addr));
      write_beat(aw_waiting[0], beat);
      aw_waiting[0].beat++;
      if (final_beat) begin
        bresp_t response;
        response.id          = aw_waiting[0].id;
        response.resp        = aw_waiting[0].resp;
        response.ready_cycle = cycle + 2;
        response.serial      = aw_waiting[0].serial;
        b_pending.push_back(response);
        void'(aw_waiting.pop_front());
      end
    end
  endfunction

  function automatic void write_step();
    if (bvalid_q && bready) begin
      bvalid_q = 1'b0;
      writes_open--;
    end

    if (awvalid && awready) begin
      burst_t burst;
      check_burst("AW", longint'(awaddr), int'(awlen), awsize, awburst);
      burst.serial      = next_serial++;
      burst.id          = awid;
      burst.addr        = longint'(awaddr);
      burst.len         = int'(awlen);
      burst.beat        = 0;
      burst.ready_cycle = 0;
      burst.resp        = range_resp(1'b1, burst.addr, burst.len);
      burst.fault       = burst_fault_of(burst.addr, burst.len);
      if (burst.fault >= 0) begin
        fault_hit_t hit;
        burst.resp = burst_faults[burst.fault].resp;
        hit.addr   = burst.addr;
        hit.len    = burst.len;
        hit.resp   = burst.resp;
        hit.effect = burst_faults[burst.fault].effect;
        hit.cycle  = cycle;
        fault_hits.push_back(hit);
        $display("%0t %m: write burst 0x%0h of %0d beats fails with %0d, data effect %0d", $time,
                 burst.addr, burst.len + 1, burst.resp, hit.effect);
      end
      if (w_beats.size() > beats_owed()) aw_after_data++;
      aw_waiting.push_back(burst);
      aw_taken++;
      writes_open++;
      if (writes_open > writes_open_max) writes_open_max = writes_open;
    end

    // AXI4 lets write data lead its address, so beats wait here for it
    if (wvalid && wready) begin
      wbeat_t beat;
      if (wlast) w_bursts_taken++;
      w_in_burst = !wlast;
      beat.data  = wdata;
      beat.strb  = wstrb;
      beat.last  = wlast;
      w_beats.push_back(beat);
    end

    take_write_data();

    if (!bvalid_q && !chance(b_gap_percent)) begin
      int pick = -1;
      if (!reorder) begin
        if (b_pending.size() > 0 && b_pending[0].ready_cycle <= cycle) pick = 0;
      end else begin
        foreach (b_pending[i]) begin
          bit older_same_id = 1'b0;
          if (b_pending[i].ready_cycle > cycle) continue;
          for (int j = 0; j < i; j++) if (b_pending[j].id == b_pending[i].id) older_same_id = 1'b1;
          if (older_same_id) continue;
          if (pick < 0 || rand32() % 2 == 0) pick = i;
        end
      end
      if (pick >= 0) begin
        bvalid_q = 1'b1;
        bid_q    = b_pending[pick].id;
        bresp_q  = b_pending[pick].resp;
        b_pending.delete(pick);
      end
    end
  endfunction

  // ===========================================================================
  // Read channels
  // ===========================================================================

  function automatic int find_read(int unsigned serial);
    foreach (rd_bursts[i]) if (rd_bursts[i].serial == serial) return i;
    return -1;
  endfunction

  function automatic bit read_eligible(int index);
    if (rd_bursts[index].ready_cycle > cycle) return 1'b0;
    for (int j = 0; j < index; j++) if (rd_bursts[j].id == rd_bursts[index].id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void read_step();
    if (rvalid_q && rready) begin
      int index = find_read(r_serial_q);
      rvalid_q = 1'b0;
      if (rlast_q && index >= 0) begin
        rd_bursts.delete(index);
        reads_open--;
        r_current_open = 1'b0;
      end
    end

    if (arvalid && arready) begin
      burst_t burst;
      check_burst("AR", longint'(araddr), int'(arlen), arsize, arburst);
      burst.serial      = next_serial++;
      burst.id          = arid;
      burst.addr        = longint'(araddr);
      burst.len         = int'(arlen);
      burst.beat        = 0;
      burst.ready_cycle = cycle + longint'(read_latency) - 1;
      burst.resp        = range_resp(1'b0, burst.addr, burst.len);
      burst.fault       = -1;
      rd_bursts.push_back(burst);
      reads_open++;
      if (reads_open > reads_open_max) reads_open_max = reads_open;
    end

    if (!rvalid_q && rd_bursts.size() > 0 && !chance(r_gap_percent)) begin
      int pick = -1;
      if (!reorder) begin
        if (read_eligible(0)) pick = 0;
      end else begin
        int eligible[$];
        int current = r_current_open ? find_read(r_current) : -1;
        foreach (rd_bursts[i]) if (read_eligible(i)) eligible.push_back(i);
        if (current >= 0 && read_eligible(current) && chance(60)) pick = current;
        else if (eligible.size() > 0) pick = eligible[rand32()%eligible.size()];
      end
      if (pick >= 0) begin
        longint unsigned addr = rd_bursts[pick].addr + longint'(rd_bursts[pick].beat) * BEAT_BYTES;
        rvalid_q   = 1'b1;
        rid_q      = rd_bursts[pick].id;
        rdata_q    = read_word(addr);
        rresp_q    = beat_errors ? range_resp(1'b0, addr, 0) : rd_bursts[pick].resp;
        rlast_q    = (rd_bursts[pick].beat == rd_bursts[pick].len);
        r_serial_q = rd_bursts[pick].serial;
        rd_bursts[pick].beat++;
        r_current      = rd_bursts[pick].serial;
        r_current_open = 1'b1;
      end
    end
  endfunction

  // ===========================================================================
  // Clocked behaviour
  // ===========================================================================

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      drop_all();
    end else begin
      check_stable();
      write_step();
      read_step();
      awready_q = chance(aw_ready_percent) && aw_allowed();
      wready_q  = chance(w_ready_percent) && w_allowed();
      arready_q = chance(ar_ready_percent);
    end

    awready_r <= awready_q;
    wready_r  <= wready_q;
    arready_r <= arready_q;
    rvalid_r  <= rvalid_q;
    rid_r     <= rid_q;
    rdata_r   <= rdata_q;
    rresp_r   <= rresp_q;
    rlast_r   <= rlast_q;
    bvalid_r  <= bvalid_q;
    bid_r     <= bid_q;
    bresp_r   <= bresp_q;
  end

endmodule
