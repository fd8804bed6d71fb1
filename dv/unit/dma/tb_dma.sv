// =============================================================================
// tb_dma.sv : random traffic testbench for the AXI4 DMA
// =============================================================================

module tb_dma;
  import vtnr_pkg::*;

  localparam longint unsigned READ_BASE = 40'hC3_4560_0000;
  localparam longint unsigned READ_REGION = 64'h1_0000;
  localparam longint unsigned WRITE_BASE = 40'h5A_0010_0000;
  localparam longint unsigned WRITE_REGION = 64'h10_0000;
  localparam int unsigned READ_SPACE = 512;  // beats each read requester can hold
  localparam int unsigned STALL_LIMIT = 40000;  // cycles without progress
  localparam int unsigned MAX_ERRORS = 1000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic        [    NUM_RD-1:0]             rd_req_valid = '0;
  logic        [    NUM_RD-1:0]             rd_req_ready;
  dma_rd_req_t [    NUM_RD-1:0]             rd_req;
  logic        [    NUM_RD-1:0]             rd_valid;
  logic        [    WORD_W-1:0]             rd_data;
  logic                                     rd_last;
  logic                                     rd_err;
  logic        [    NUM_WR-1:0]             wr_req_valid = '0;
  logic        [    NUM_WR-1:0]             wr_req_ready;
  dma_wr_req_t [    NUM_WR-1:0]             wr_req;
  logic        [    NUM_WR-1:0]             wr_data_valid = '0;
  logic        [    NUM_WR-1:0]             wr_data_ready;
  logic        [    NUM_WR-1:0][WORD_W-1:0] wr_data;
  logic                                     rd_issue;
  logic        [    SLOT_W-1:0]             rd_issue_slot;
  logic                                     rd_done;
  logic        [    SLOT_W-1:0]             rd_done_slot;
  logic                                     rd_err_valid;
  dma_rd_err_t                              rd_err_info;
  logic                                     wr_ack_valid;
  dma_wr_ack_t                              wr_ack;

  logic        [  AXI_ID_W-1:0]             awid;
  logic        [    ADDR_W-1:0]             awaddr;
  logic        [ AXI_LEN_W-1:0]             awlen;
  logic        [           2:0]             awsize;
  logic        [           1:0]             awburst;
  logic                                     awlock;
  logic        [           3:0]             awcache;
  logic        [           2:0]             awprot;
  logic        [           3:0]             awqos;
  logic                                     awvalid;
  logic                                     awready;
  logic        [AXI_DATA_W-1:0]             wdata;
  logic        [AXI_STRB_W-1:0]             wstrb;
  logic                                     wlast;
  logic                                     wvalid;
  logic                                     wready;
  logic        [  AXI_ID_W-1:0]             bid;
  logic        [           1:0]             bresp;
  logic                                     bvalid;
  logic                                     bready;
  logic        [  AXI_ID_W-1:0]             arid;
  logic        [    ADDR_W-1:0]             araddr;
  logic        [ AXI_LEN_W-1:0]             arlen;
  logic        [           2:0]             arsize;
  logic        [           1:0]             arburst;
  logic                                     arlock;
  logic        [           3:0]             arcache;
  logic        [           2:0]             arprot;
  logic        [           3:0]             arqos;
  logic                                     arvalid;
  logic                                     arready;
  logic        [  AXI_ID_W-1:0]             rid;
  logic        [AXI_DATA_W-1:0]             rdata;
  logic        [           1:0]             rresp;
  logic                                     rlast;
  logic                                     rvalid;
  logic                                     rready;

  vtnr_dma u_dma (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rd_req_valid (rd_req_valid),
      .o_rd_req_ready (rd_req_ready),
      .i_rd_req       (rd_req),
      .o_rd_valid     (rd_valid),
      .o_rd_data      (rd_data),
      .o_rd_last      (rd_last),
      .o_rd_err       (rd_err),
      .i_wr_req_valid (wr_req_valid),
      .o_wr_req_ready (wr_req_ready),
      .i_wr_req       (wr_req),
      .i_wr_data_valid(wr_data_valid),
      .o_wr_data_ready(wr_data_ready),
      .i_wr_data      (wr_data),
      .o_rd_issue     (rd_issue),
      .o_rd_issue_slot(rd_issue_slot),
      .o_rd_done      (rd_done),
      .o_rd_done_slot (rd_done_slot),
      .o_rd_err_valid (rd_err_valid),
      .o_rd_err_info  (rd_err_info),
      .o_wr_ack_valid (wr_ack_valid),
      .o_wr_ack       (wr_ack),
      .o_awid         (awid),
      .o_awaddr       (awaddr),
      .o_awlen        (awlen),
      .o_awsize       (awsize),
      .o_awburst      (awburst),
      .o_awlock       (awlock),
      .o_awcache      (awcache),
      .o_awprot       (awprot),
      .o_awqos        (awqos),
      .o_awvalid      (awvalid),
      .i_awready      (awready),
      .o_wdata        (wdata),
      .o_wstrb        (wstrb),
      .o_wlast        (wlast),
      .o_wvalid       (wvalid),
      .i_wready       (wready),
      .i_bid          (bid),
      .i_bresp        (bresp),
      .i_bvalid       (bvalid),
      .o_bready       (bready),
      .o_arid         (arid),
      .o_araddr       (araddr),
      .o_arlen        (arlen),
      .o_arsize       (arsize),
      .o_arburst      (arburst),
      .o_arlock       (arlock),
      .o_arcache      (arcache),
      .o_arprot       (arprot),
      .o_arqos        (arqos),
      .o_arvalid      (arvalid),
      .i_arready      (arready),
      .i_rid          (rid),
      .i_rdata        (rdata),
      .i_rresp        (rresp),
      .i_rlast        (rlast),
      .i_rvalid       (rvalid),
      .o_rready       (rready)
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
  // Test state
  // ===========================================================================

  typedef struct {
    bit              is_write;
    int unsigned     requester;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     ctx;
    int unsigned     frame;
    int unsigned     slot;
    int unsigned     row;
    bit              row_last;
    int unsigned     beats_covered;    // by AR or AW bursts seen so far
    int unsigned     bursts;
    int unsigned     bursts_answered;
    bit              failed;
    bit              aborted;          // lost in a reset
  } request_t;

  typedef struct {
    int              request;
    longint unsigned addr;
    int unsigned     len;
    logic [1:0]      resp;
    int unsigned     beat;
  } burst_t;

  typedef struct {
    bit              is_write;
    longint unsigned lo;
    longint unsigned hi;
    logic [1:0]      resp;
  } range_t;

  typedef struct {
    logic [WORD_W-1:0] data;
    logic              last;
  } w_beat_t;

  string mode;
  int unsigned seed;
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  int unsigned reads_per_requester;
  int unsigned writes_per_requester;
  bit inject_errors;
  bit traffic_on = 1'b0;

  request_t requests[$];
  range_t ranges[$];

  // read side, per requester
  int rd_to_send[NUM_RD][$];
  int rd_to_cover[NUM_RD][$];
  int rd_to_deliver[NUM_RD][$];
  burst_t rd_out_bursts[NUM_RD][$];  // bursts in the order the DMA returns them
  burst_t rd_axi_bursts[NUM_RD][$];  // bursts as the memory answers them
  burst_t rd_err_expect[NUM_RD][$];
  int unsigned rd_space_used[NUM_RD];
  int unsigned rd_delivered_beat[NUM_RD];

  // write side, per requester
  int wr_to_send[NUM_WR][$];
  int wr_to_cover[NUM_WR][$];
  int wr_to_ack[NUM_WR][$];
  int wr_data_queue[NUM_WR][$];
  int unsigned wr_data_beat[NUM_WR];
  burst_t w_order[$];  // AW order, for the W channel
  w_beat_t w_early[$];  // W beats taken before their address
  burst_t w_failed[$];  // write bursts answered with an error
  burst_t b_expect[NUM_WR][$];
  longint unsigned wr_next_addr[NUM_WR];

  // slot holds
  int unsigned issue_count[NUM_SLOTS];
  int unsigned done_count[NUM_SLOTS];
  int unsigned ar_count[NUM_SLOTS];
  int unsigned rlast_count[NUM_SLOTS];

  // statistics
  int unsigned reads_done_count = 0;
  int unsigned writes_acked = 0;
  int unsigned failed_read_bursts = 0;
  int unsigned failed_write_bursts = 0;
  int unsigned rd_beats_out = 0;
  int unsigned late_errors_seen = 0;
  int unsigned w_ahead_bursts = 0;  // addresses taken after some of their data
  int unsigned reads_axi_open = 0;
  int unsigned writes_axi_open = 0;
  longint unsigned perf_first_cycle;
  longint unsigned perf_last_cycle;
  int unsigned perf_beats;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR mode %s seed %0d cycle %0d: %s", mode, seed, cycle, what);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED %0d errors, stopped at cycle %0d", errors, cycle);
      $fatal(1, "error limit reached");
    end
  endfunction

  function automatic logic [WORD_W-1:0] read_pattern(longint unsigned addr);
    logic [WORD_W-1:0] word;
    for (int i = 0; i < WORD_W / 32; i++) word[i*32+:32] = 32'(addr >> 5) * 32'h0101_0101 + i;
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] write_pattern(int request, int unsigned beat);
    logic [WORD_W-1:0] word;
    for (int i = 0; i < WORD_W / 32; i++) word[i*32+:32] = {16'(request), 8'(beat), 8'(i)} ^ seed;
    return word;
  endfunction

  function automatic logic [1:0] range_resp(bit is_write, longint unsigned addr, int unsigned len);
    longint unsigned top_byte;
    top_byte = addr + (longint'(len) + 1) * BEAT_BYTES;
    foreach (ranges[i])
    if (ranges[i].is_write == is_write && addr < ranges[i].hi && top_byte > ranges[i].lo)
      return ranges[i].resp;
    return RESP_OKAY;
  endfunction

  // with per-beat errors only the beats inside a range fail, yet the burst still fails whole
  bit beat_errors = 1'b0;

  function automatic bit expect_beat_err(burst_t burst, longint unsigned addr);
    return is_error(beat_errors ? range_resp(1'b0, addr, 0) : burst.resp);
  endfunction

  function automatic bit burst_has_resp(burst_t burst, logic [1:0] resp);
    if (!beat_errors) return resp == burst.resp;
    for (int beat = 0; beat <= int'(burst.len); beat++)
    if (range_resp(1'b0, burst.addr + longint'(beat) * BEAT_BYTES, 0) == resp) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit is_error(logic [1:0] resp);
    return resp == RESP_SLVERR || resp == RESP_DECERR;
  endfunction

  function automatic string describe(int index);
    request_t request;
    string    kind;
    request = requests[index];
    if (request.is_write) kind = "write";
    else kind = "read";
    return $sformatf(
        "%s req %0d requester %0d addr 0x%0h beats %0d ctx %0d frame %0d slot %0d",
        kind,
        index,
        request.requester,
        request.addr,
        request.beats,
        request.ctx,
        request.frame,
        request.slot
    );
  endfunction

  function automatic void add_range(bit is_write, longint unsigned lo, longint unsigned hi,
                                    logic [1:0] resp);
    range_t range;
    range.is_write = is_write;
    range.lo       = lo;
    range.hi       = hi;
    range.resp     = resp;
    ranges.push_back(range);
    u_mem.add_error_range(is_write, lo, hi, resp);
  endfunction

  // ===========================================================================
  // Request generation
  // ===========================================================================

  function automatic int unsigned random_beats(int unsigned longest);
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (longest <= 16 || pick < 70) return $urandom_range(1, 16);
    if (pick < 90) return $urandom_range(17, 64);
    return $urandom_range(65, longest);
  endfunction

  function automatic void make_read(int unsigned requester, int unsigned beats);
    request_t request;
    longint unsigned words;
    request = '{default: 0};
    request.requester = requester;
    request.beats = beats;
    words = (READ_REGION / BEAT_BYTES) - beats;
    request.addr = READ_BASE + requester * READ_REGION +
        longint'($urandom_range(0, 32'(words))) * BEAT_BYTES;
    request.ctx = $urandom_range(0, NUM_CTX - 1);
    request.frame = $urandom_range(0, (1 << FRAME_W) - 1);
    request.slot = $urandom_range(0, NUM_SLOTS - 1);
    requests.push_back(request);
    rd_to_send[requester].push_back(requests.size() - 1);
  endfunction

  // One read of a failing range with a long latency, then reads that reuse
  // its context tag for later frames while the failed burst is still out.
  function automatic void make_late_error();
    longint unsigned lo;
    lo = READ_BASE + 32'h400;
    add_range(1'b0, lo, lo + BEAT_BYTES, RESP_SLVERR);
    make_read(0, 8);
    requests[$].addr  = lo;
    requests[$].ctx   = 1;
    requests[$].frame = 16'h1234;
    for (int i = 0; i < 40; i++) begin
      for (int r = 1; r < NUM_RD; r++) begin
        make_read(r, random_beats(64));
        requests[$].ctx   = 1;
        requests[$].frame = 16'h1238 + 4 * i;
      end
    end
  endfunction

  function automatic void make_write(int unsigned requester, int unsigned beats, int unsigned row,
                                     bit row_last, int unsigned ctx, int unsigned slot);
    request_t request;
    request           = '{default: 0};
    request.is_write  = 1'b1;
    request.requester = requester;
    request.beats     = beats;
    request.addr      = wr_next_addr[requester];
    request.ctx       = ctx;
    request.slot      = slot;
    request.row       = row;
    request.row_last  = row_last;
    wr_next_addr[requester] += longint'(beats + $urandom_range(0, 3)) * BEAT_BYTES;
    if (wr_next_addr[requester] >= WRITE_BASE + (requester + 1) * WRITE_REGION)
      $fatal(1, "write region of requester %0d exhausted", requester);
    for (int beat = 0; beat < int'(beats); beat++)
    u_mem.write_word(request.addr + longint'(beat) * BEAT_BYTES, read_pattern(
                     request.addr + longint'(beat) * BEAT_BYTES));
    requests.push_back(request);
    wr_to_send[requester].push_back(requests.size() - 1);
  endfunction

  function automatic void make_write_rows(int unsigned requester, int unsigned count);
    int unsigned made = 0;
    int unsigned row = 0;
    while (made < count) begin
      int unsigned in_row;
      int unsigned ctx;
      int unsigned slot;
      in_row = $urandom_range(1, 4);
      ctx    = $urandom_range(0, NUM_CTX - 1);
      slot   = $urandom_range(0, NUM_SLOTS - 1);
      for (int i = 0; i < int'(in_row); i++)
      make_write(requester, random_beats(256), row % (1 << BY_W), i == int'(in_row) - 1, ctx, slot);
      made += in_row;
      row++;
    end
  endfunction

  function automatic void preload_reads();
    for (
        longint unsigned addr = READ_BASE;
        addr < READ_BASE + NUM_RD * READ_REGION;
        addr += BEAT_BYTES
    )
    u_mem.write_word(addr, read_pattern(addr));
  endfunction

  function automatic void make_error_ranges();
    for (int requester = 0; requester < NUM_RD; requester++) begin
      for (int i = 0; i < 3; i++) begin
        longint unsigned lo;
        lo = READ_BASE + requester * READ_REGION +
            longint'($urandom_range(0, 32'(READ_REGION / BEAT_BYTES) - 8)) * BEAT_BYTES;
        add_range(1'b0, lo, lo + longint'($urandom_range(1, 4)) * BEAT_BYTES,
                  (i == 0) ? RESP_SLVERR : (i == 1) ? RESP_DECERR : RESP_EXOKAY);
      end
    end
    for (int requester = 0; requester < NUM_WR; requester++) begin
      for (int i = 0; i < 4; i++) begin
        longint unsigned lo;
        lo = WRITE_BASE + requester * WRITE_REGION + longint'($urandom_range(0, 4096)) * BEAT_BYTES;
        add_range(
            1'b1, lo, lo + BEAT_BYTES,
            (i == 0) ? RESP_SLVERR : (i == 1) ? RESP_DECERR : (i == 2) ? RESP_EXOKAY : RESP_SLVERR);
      end
    end
  endfunction

  // ===========================================================================
  // Requester drivers
  // ===========================================================================

  int unsigned request_gap_percent = 20;
  int unsigned data_gap_percent = 20;

  always @(posedge clk) begin
    for (int r = 0; r < NUM_RD; r++) begin
      if (!rd_req_valid[r] || rd_req_ready[r] || !rst_n) begin
        rd_req_valid[r] <= 1'b0;
        if (rst_n && traffic_on && rd_to_send[r].size() > 0 && $urandom_range(
                0, 99
            ) >= request_gap_percent) begin
          int index;
          index = rd_to_send[r][0];
          if (rd_space_used[r] + requests[index].beats <= READ_SPACE) begin
            void'(rd_to_send[r].pop_front());
            rd_space_used[r] += requests[index].beats;
            rd_req[r].addr  <= ADDR_W'(requests[index].addr);
            rd_req[r].beats <= REQ_BEATS_W'(requests[index].beats);
            rd_req[r].ctx   <= CTX_W'(requests[index].ctx);
            rd_req[r].frame <= FRAME_W'(requests[index].frame);
            rd_req[r].slot  <= SLOT_W'(requests[index].slot);
            rd_req_valid[r] <= 1'b1;
            rd_to_cover[r].push_back(index);
            rd_to_deliver[r].push_back(index);
          end
        end
      end
    end

    for (int w = 0; w < NUM_WR; w++) begin
      if (!wr_req_valid[w] || wr_req_ready[w] || !rst_n) begin
        wr_req_valid[w] <= 1'b0;
        if (rst_n && traffic_on && wr_to_send[w].size() > 0 && $urandom_range(
                0, 99
            ) >= request_gap_percent) begin
          int index;
          index = wr_to_send[w].pop_front();
          wr_req[w].addr     <= ADDR_W'(requests[index].addr);
          wr_req[w].beats    <= REQ_BEATS_W'(requests[index].beats);
          wr_req[w].ctx      <= CTX_W'(requests[index].ctx);
          wr_req[w].slot     <= SLOT_W'(requests[index].slot);
          wr_req[w].row      <= BY_W'(requests[index].row);
          wr_req[w].row_last <= requests[index].row_last;
          wr_req_valid[w]    <= 1'b1;
          wr_to_cover[w].push_back(index);
          wr_to_ack[w].push_back(index);
          wr_data_queue[w].push_back(index);
        end
      end

      // data beats of presented requests, in order
      if (!wr_data_valid[w] || wr_data_ready[w] || !rst_n) begin
        wr_data_valid[w] <= 1'b0;
        if (rst_n && wr_data_queue[w].size() > 0 && $urandom_range(0, 99) >= data_gap_percent) begin
          int index;
          index = wr_data_queue[w][0];
          wr_data[w]       <= write_pattern(index, wr_data_beat[w]);
          wr_data_valid[w] <= 1'b1;
          wr_data_beat[w]++;
          if (wr_data_beat[w] == requests[index].beats) begin
            void'(wr_data_queue[w].pop_front());
            wr_data_beat[w] = 0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // AXI monitors
  // ===========================================================================

  // pairs W beats with the addresses in the order both were taken
  function automatic void match_write_data();
    while (w_order.size() > 0 && w_early.size() > 0) begin
      int unsigned request_beat;
      w_beat_t beat;
      beat = w_early.pop_front();
      request_beat = (w_order[0].addr - requests[w_order[0].request].addr) / BEAT_BYTES +
          w_order[0].beat;
      if (beat.data !== write_pattern(w_order[0].request, request_beat))
        fail($sformatf("W data wrong on beat %0d of %s", request_beat, describe(w_order[0].request)
             ));
      if (beat.last !== (w_order[0].beat == w_order[0].len))
        fail($sformatf(
             "WLAST %0b on beat %0d of a %0d-beat burst",
             beat.last,
             w_order[0].beat,
             w_order[0].len + 1
             ));
      w_order[0].beat++;
      if (w_order[0].beat > w_order[0].len) void'(w_order.pop_front());
    end
  endfunction

  // a burst must continue the oldest request of its ID that is not yet covered
  function automatic int cover_burst(bit is_write, int unsigned id, longint unsigned addr,
                                     int unsigned len);
    int index;
    longint unsigned expect_addr;
    if (is_write ? wr_to_cover[id].size() == 0 : rd_to_cover[id].size() == 0) begin
      fail($sformatf(
           "%s burst ID %0d addr 0x%0h with no request open", is_write ? "AW" : "AR", id, addr));
      return -1;
    end
    index = is_write ? wr_to_cover[id][0] : rd_to_cover[id][0];
    expect_addr = requests[index].addr + longint'(requests[index].beats_covered) * BEAT_BYTES;
    if (addr != expect_addr)
      fail($sformatf(
           "%s ID %0d addr 0x%0h, expected 0x%0h for %s",
           is_write ? "AW" : "AR",
           id,
           addr,
           expect_addr,
           describe(
               index
           )
           ));
    if (requests[index].beats_covered + len + 1 > requests[index].beats)
      fail($sformatf(
           "%s ID %0d len %0d runs past %s", is_write ? "AW" : "AR", id, len, describe(index)));
    if (len > MAX_BURST_BEATS - 1)
      fail($sformatf("%s ID %0d len %0d above 15", is_write ? "AW" : "AR", id, len));
    if ((addr % 4096) + (longint'(len) + 1) * BEAT_BYTES > 4096)
      fail($sformatf(
           "%s ID %0d addr 0x%0h len %0d crosses 4 KB", is_write ? "AW" : "AR", id, addr, len));
    requests[index].beats_covered += len + 1;
    requests[index].bursts++;
    if (requests[index].beats_covered >= requests[index].beats) begin
      if (is_write) void'(wr_to_cover[id].pop_front());
      else void'(rd_to_cover[id].pop_front());
    end
    return index;
  endfunction

  // reset sampled at the previous edge
  logic rst_seen_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // fixed AXI fields
      if (arvalid && (arlock !== 1'b0 || arcache !== 4'b0011 || arprot !== 3'b000 ||
                      arqos !== 4'b0000))
        fail("AR lock, cache, prot or qos not at the fixed values");
      if (awvalid && (awlock !== 1'b0 || awcache !== 4'b0011 || awprot !== 3'b000 ||
                      awqos !== 4'b0000))
        fail("AW lock, cache, prot or qos not at the fixed values");
      if (wvalid && wstrb !== '1) fail("WSTRB not all ones");
      if (cycle > 2 && !rst_seen_q && (!rready || !bready))
        fail("RREADY or BREADY low out of reset");
      if (!$onehot0(rd_valid)) fail($sformatf("o_rd_valid 0b%b not one-hot", rd_valid));

      // slot holds, checked before this edge's AR handshakes count
      if (rd_issue) issue_count[rd_issue_slot]++;
      if (rd_done) done_count[rd_done_slot]++;
      if (rvalid && rready && rlast) begin
        if (rid >= NUM_RD || rd_axi_bursts[rid].size() == 0) begin
          fail($sformatf("R last on ID %0d with no burst open", rid));
        end else begin
          burst_t burst;
          burst = rd_axi_bursts[rid].pop_front();
          rlast_count[requests[burst.request].slot]++;
          reads_axi_open--;
        end
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (done_count[s] > issue_count[s])
          fail($sformatf(
               "slot %0d: o_rd_done count %0d above o_rd_issue count %0d",
               s,
               done_count[s],
               issue_count[s]
               ));
        else if (issue_count[s] - done_count[s] < ar_count[s] - rlast_count[s])
          fail($sformatf(
               "slot %0d: %0d bursts in flight but only %0d held",
               s,
               ar_count[s] - rlast_count[s],
               issue_count[s] - done_count[s]
               ));
      end

      // read addresses
      if (arvalid && arready) begin
        int index;
        if (arid >= NUM_RD) begin
          fail($sformatf("AR ID %0d is not a read requester", arid));
        end else begin
          index = cover_burst(1'b0, arid, araddr, arlen);
          if (index >= 0) begin
            burst_t burst;
            burst.request = index;
            burst.addr    = araddr;
            burst.len     = arlen;
            burst.resp    = range_resp(1'b0, araddr, arlen);
            burst.beat    = 0;
            rd_out_bursts[arid].push_back(burst);
            rd_axi_bursts[arid].push_back(burst);
            ar_count[requests[index].slot]++;
            reads_axi_open++;
            if (reads_axi_open > MAX_RD_OUTSTANDING)
              fail($sformatf("%0d read bursts outstanding", reads_axi_open));
            if (is_error(burst.resp)) begin
              rd_err_expect[arid].push_back(burst);
              failed_read_bursts++;
            end
          end
        end
      end

      // write addresses
      if (awvalid && awready) begin
        int index;
        if (awid >= NUM_WR) begin
          fail($sformatf("AW ID %0d is not a write requester", awid));
        end else begin
          index = cover_burst(1'b1, awid, awaddr, awlen);
          if (index >= 0) begin
            burst_t burst;
            burst.request = index;
            burst.addr    = awaddr;
            burst.len     = awlen;
            burst.resp    = range_resp(1'b1, awaddr, awlen);
            burst.beat    = 0;
            w_order.push_back(burst);
            b_expect[awid].push_back(burst);
            if (w_early.size() > 0) w_ahead_bursts++;
            writes_axi_open++;
            if (writes_axi_open > MAX_WR_OUTSTANDING)
              fail($sformatf("%0d write bursts outstanding", writes_axi_open));
            if (is_error(burst.resp)) begin
              failed_write_bursts++;
              w_failed.push_back(burst);
            end
          end
        end
      end

      // write data, in address order, possibly ahead of its address
      if (wvalid && wready) w_early.push_back('{data: wdata, last: wlast});
      match_write_data();

      // write responses
      if (bvalid && bready) begin
        if (bid >= NUM_WR || b_expect[bid].size() == 0) begin
          fail($sformatf("B on ID %0d with no burst open", bid));
        end else begin
          burst_t burst;
          burst = b_expect[bid].pop_front();
          requests[burst.request].bursts_answered++;
          if (is_error(bresp)) requests[burst.request].failed = 1'b1;
          writes_axi_open--;
        end
      end
    end
  end

  // ===========================================================================
  // Requester-side checks
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      // read data
      for (int r = 0; r < NUM_RD; r++) begin
        if (rd_valid[r]) begin
          last_progress = cycle;
          rd_beats_out++;
          if (perf_beats == 0) perf_first_cycle = cycle;
          perf_beats++;
          perf_last_cycle = cycle;
          if (rd_to_deliver[r].size() == 0 || rd_out_bursts[r].size() == 0) begin
            fail($sformatf("o_rd_valid[%0d] with no read open", r));
          end else begin
            int index;
            longint unsigned addr;
            bit expect_last;
            index = rd_to_deliver[r][0];
            addr = requests[index].addr + longint'(rd_delivered_beat[r]) * BEAT_BYTES;
            expect_last = (rd_delivered_beat[r] == requests[index].beats - 1);
            if (rd_out_bursts[r][0].request != index)
              fail($sformatf("requester %0d beat of %s arrives before its burst", r, describe(index)
                   ));
            if (rd_data !== read_pattern(addr))
              fail($sformatf(
                   "read data wrong at 0x%0h, beat %0d of %s",
                   addr,
                   rd_delivered_beat[r],
                   describe(
                       index
                   )
                   ));
            if (rd_last !== expect_last)
              fail($sformatf(
                   "o_rd_last %0b on beat %0d of %s", rd_last, rd_delivered_beat[r], describe(index)
                   ));
            if (rd_err !== expect_beat_err(rd_out_bursts[r][0], addr))
              fail($sformatf(
                   "o_rd_err %0b at 0x%0h, burst resp %0d, %s",
                   rd_err,
                   addr,
                   rd_out_bursts[r][0].resp,
                   describe(
                       index
                   )
                   ));
            rd_out_bursts[r][0].beat++;
            if (rd_out_bursts[r][0].beat > rd_out_bursts[r][0].len)
              void'(rd_out_bursts[r].pop_front());
            rd_delivered_beat[r]++;
            if (expect_last) begin
              void'(rd_to_deliver[r].pop_front());
              rd_delivered_beat[r] = 0;
              rd_space_used[r] -= requests[index].beats;
              reads_done_count++;
            end
          end
        end
      end

      // failed read bursts
      if (rd_err_valid) begin
        int r;
        r = int'(rd_err_info.requester);
        if (r >= NUM_RD || rd_err_expect[r].size() == 0) begin
          fail($sformatf("o_rd_err_valid for requester %0d with no failed burst", r));
        end else begin
          burst_t burst;
          burst = rd_err_expect[r].pop_front();
          if (rd_err_info.ctx != requests[burst.request].ctx ||
              rd_err_info.frame != FRAME_W'(requests[burst.request].frame) ||
              rd_err_info.slot != requests[burst.request].slot || !burst_has_resp(
                  burst, rd_err_info.resp
              ))
            fail($sformatf(
                 "o_rd_err_info ctx %0d frame %0d slot %0d resp %0d, expected %0d %0d %0d %0d (%s)",
                 rd_err_info.ctx,
                 rd_err_info.frame,
                 rd_err_info.slot,
                 rd_err_info.resp,
                 requests[burst.request].ctx,
                 requests[burst.request].frame,
                 requests[burst.request].slot,
                 burst.resp,
                 describe(
                     burst.request
                 )
                 ));
          late_errors_seen++;
        end
      end

      // write acknowledgements
      if (wr_ack_valid) begin
        int w;
        last_progress = cycle;
        w = int'(wr_ack.requester);
        if (w >= NUM_WR || wr_to_ack[w].size() == 0) begin
          fail($sformatf("o_wr_ack for requester %0d with no write open", w));
        end else begin
          int index;
          request_t request;
          index   = wr_to_ack[w].pop_front();
          request = requests[index];
          if (request.beats_covered != request.beats || request.bursts_answered != request.bursts)
            fail($sformatf(
                 "o_wr_ack before all bursts answered (%0d of %0d), %s",
                 request.bursts_answered,
                 request.bursts,
                 describe(
                     index
                 )
                 ));
          if (wr_ack.slot != request.slot || wr_ack.ctx != request.ctx ||
              wr_ack.row != BY_W'(request.row) || wr_ack.row_last != request.row_last ||
              wr_ack.error != request.failed)
            fail($sformatf(
                 "o_wr_ack slot %0d ctx %0d row %0d row_last %0b error %0b, expected %0d %0d %0d %0b %0b (%s)",
                 wr_ack.slot,
                 wr_ack.ctx,
                 wr_ack.row,
                 wr_ack.row_last,
                 wr_ack.error,
                 request.slot,
                 request.ctx,
                 request.row,
                 request.row_last,
                 request.failed,
                 describe(
                     index
                 )
                 ));
          writes_acked++;
        end
      end
    end
  end

  // ===========================================================================
  // Reset behaviour and watchdog
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_seen_q && !rst_n) begin
      if (arvalid || awvalid || wvalid || rready || bready || |rd_valid || wr_ack_valid ||
          rd_err_valid || rd_issue || rd_done)
        fail($sformatf(
             "output high in reset: ar %b aw %b w %b rready %b bready %b rd_valid %b ack %b err %b issue %b done %b rd_ready %b wr_ready %b",
             arvalid,
             awvalid,
             wvalid,
             rready,
             bready,
             rd_valid,
             wr_ack_valid,
             rd_err_valid,
             rd_issue,
             rd_done,
             rd_req_ready,
             wr_req_ready
             ));
    end
    rst_seen_q <= !rst_n;

    if (traffic_on && cycle - last_progress > STALL_LIMIT) begin
      $display("TEST FAILED %0d errors, watchdog: no read beat or write ack for %0d cycles",
               errors, STALL_LIMIT);
      $fatal(1, "cycle watchdog expired, mode %s seed %0d", mode, seed);
    end
  end

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================

  function automatic void drop_in_flight();
    foreach (requests[i]) requests[i].aborted = 1'b1;
    for (int r = 0; r < NUM_RD; r++) begin
      rd_to_send[r].delete();
      rd_to_cover[r].delete();
      rd_to_deliver[r].delete();
      rd_out_bursts[r].delete();
      rd_axi_bursts[r].delete();
      rd_err_expect[r].delete();
      rd_space_used[r]     = 0;
      rd_delivered_beat[r] = 0;
    end
    for (int w = 0; w < NUM_WR; w++) begin
      wr_to_send[w].delete();
      wr_to_cover[w].delete();
      wr_to_ack[w].delete();
      wr_data_queue[w].delete();
      b_expect[w].delete();
      wr_data_beat[w] = 0;
    end
    w_order.delete();
    w_early.delete();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      issue_count[s] = 0;
      done_count[s]  = 0;
      ar_count[s]    = 0;
      rlast_count[s] = 0;
    end
    reads_axi_open  = 0;
    writes_axi_open = 0;
  endfunction

  // ===========================================================================
  // Final checks
  // ===========================================================================

  function automatic void check_end();
    int unsigned bursts_per_slot[NUM_SLOTS];
    bursts_per_slot = '{default: 0};
    for (int r = 0; r < NUM_RD; r++)
    if (rd_to_deliver[r].size() != 0 || rd_to_send[r].size() != 0)
      fail(
          $sformatf(
          "requester %0d: %0d reads not returned", r, rd_to_deliver[r].size() + rd_to_send[r].size()
          ));
    for (int r = 0; r < NUM_RD; r++)
    if (rd_err_expect[r].size() != 0)
      fail($sformatf(
           "requester %0d: %0d failed bursts never reported on o_rd_err_valid",
           r,
           rd_err_expect[r].size()
           ));
    for (int w = 0; w < NUM_WR; w++)
    if (wr_to_ack[w].size() != 0 || wr_to_send[w].size() != 0)
      fail($sformatf(
           "write requester %0d: %0d writes not acknowledged",
           w,
           wr_to_ack[w].size() + wr_to_send[w].size()
           ));

    foreach (requests[i])
    if (!requests[i].is_write && !requests[i].aborted)
      bursts_per_slot[requests[i].slot] += requests[i].bursts;
    for (int s = 0; s < NUM_SLOTS; s++)
    if (issue_count[s] != bursts_per_slot[s] || done_count[s] != bursts_per_slot[s])
      fail($sformatf(
           "slot %0d: %0d read bursts, %0d o_rd_issue, %0d o_rd_done",
           s,
           bursts_per_slot[s],
           issue_count[s],
           done_count[s]
           ));

    // memory contents after the writes
    foreach (requests[i]) begin
      if (requests[i].is_write && !requests[i].aborted) begin
        for (int beat = 0; beat < int'(requests[i].beats); beat++) begin
          longint unsigned addr;
          logic [WORD_W-1:0] expect_word;
          addr = requests[i].addr + longint'(beat) * BEAT_BYTES;
          expect_word = write_pattern(i, beat);
          foreach (w_failed[k])
          if (addr >= w_failed[k].addr &&
              addr < w_failed[k].addr + (longint'(w_failed[k].len) + 1) * BEAT_BYTES)
            expect_word = read_pattern(addr);
          if (u_mem.read_word(addr) !== expect_word)
            fail($sformatf(
                 "memory at 0x%0h after %s: expected %h, got %h",
                 addr,
                 describe(
                     i
                 ),
                 expect_word[31:0],
                 u_mem.read_word(
                     addr
                 ) [31:0]
                 ));
        end
      end
    end

    if (w_early.size() != 0 || w_order.size() != 0)
      fail($sformatf(
           "%0d W beats without an address, %0d addresses without all their data",
           w_early.size(),
           w_order.size()
           ));
    if (u_mem.write_beats_waiting() != 0)
      fail($sformatf("memory holds %0d W beats with no address", u_mem.write_beats_waiting()));
    if (u_mem.write_mode_of() == 3 && writes_acked != 0 && w_ahead_bursts == 0)
      fail("write mode 3 took no address after its data");
    if (mode == "late_error" && late_errors_seen != 1)
      fail($sformatf("%0d read errors reported, expected the one late error", late_errors_seen));
    if (u_mem.protocol_errors() != 0)
      fail($sformatf("memory model counted %0d protocol errors", u_mem.protocol_errors()));
    if (u_mem.max_reads_outstanding() > MAX_RD_OUTSTANDING)
      fail($sformatf("%0d reads outstanding at most, limit 32", u_mem.max_reads_outstanding()));
    if (u_mem.max_writes_outstanding() > MAX_WR_OUTSTANDING)
      fail($sformatf("%0d writes outstanding at most, limit 16", u_mem.max_writes_outstanding()));
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned read_latency;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    process::self().srandom(seed);

    for (int w = 0; w < NUM_WR; w++) begin
      wr_next_addr[w] = WRITE_BASE + w * WRITE_REGION;
      wr_data_beat[w] = 0;
    end
    for (int r = 0; r < NUM_RD; r++) begin
      rd_space_used[r]     = 0;
      rd_delivered_beat[r] = 0;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      issue_count[s] = 0;
      done_count[s]  = 0;
      ar_count[s]    = 0;
      rlast_count[s] = 0;
    end
    perf_beats = 0;
    preload_reads();

    case (mode)
      "perf": begin
        read_latency = 200;
        u_mem.set_read_latency(200);
        u_mem.set_ready_percent(100, 100, 100);
        u_mem.set_resp_gap_percent(0, 0);
        u_mem.set_reorder(1'b0);
        request_gap_percent = 0;
        data_gap_percent = 0;
        for (int i = 0; i < 400; i++) for (int r = 0; r < NUM_RD; r++) make_read(r, 8);
      end
      "clean": begin
        read_latency = 20;
        u_mem.set_read_latency(read_latency);
        u_mem.set_ready_percent(100, 100, 100);
        u_mem.set_resp_gap_percent(0, 0);
        u_mem.set_reorder(1'b0);
        request_gap_percent = 10;
        data_gap_percent = 0;
        for (int r = 0; r < NUM_RD; r++)
        for (int i = 0; i < 60; i++) make_read(r, random_beats(256));
        for (int w = 0; w < NUM_WR; w++) make_write_rows(w, 60);
      end
      "late_error": begin
        read_latency = 3000;
        u_mem.set_read_latency(read_latency);
        u_mem.set_ready_percent(100, 100, 100);
        u_mem.set_resp_gap_percent(0, 0);
        u_mem.set_reorder(1'b0);
        request_gap_percent = 0;
        data_gap_percent = 0;
        make_late_error();
      end
      default: begin
        if (mode != "random" && mode != "reset" && mode != "partial")
          $fatal(1, "unknown mode %s", mode);
        beat_errors = (mode == "partial");
        u_mem.set_read_errors_per_beat(beat_errors);
        read_latency = $urandom_range(1, 120);
        u_mem.set_read_latency(read_latency);
        u_mem.set_ready_percent($urandom_range(40, 100), $urandom_range(40, 100), $urandom_range(
                                40, 100));
        u_mem.set_resp_gap_percent($urandom_range(0, 40), $urandom_range(0, 40));
        u_mem.set_reorder(1'b1);
        request_gap_percent = $urandom_range(0, 60);
        data_gap_percent = $urandom_range(0, 40);
        make_error_ranges();
        for (int r = 0; r < NUM_RD; r++)
        for (int i = 0; i < 200; i++) make_read(r, random_beats(256));
        for (int w = 0; w < NUM_WR; w++) make_write_rows(w, 150);
      end
    endcase
    $display("mode %s seed %0d read latency %0d, %0d requests, %0d error ranges, write mode %0d",
             mode, seed, read_latency, requests.size(), ranges.size(), u_mem.write_mode_of());

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    traffic_on <= 1'b1;

    // reset with traffic in flight, then a fresh batch that must complete
    if (mode == "reset") begin
      repeat ($urandom_range(1500, 4000)) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      drop_in_flight();
      repeat (4) @(posedge clk);
      drop_in_flight();
      $display("reset at cycle %0d with traffic in flight", cycle);
      for (int r = 0; r < NUM_RD; r++) for (int i = 0; i < 40; i++) make_read(r, random_beats(256));
      for (int w = 0; w < NUM_WR; w++) make_write_rows(w, 40);
      rst_n <= 1'b1;
      last_progress = cycle;
    end

    forever begin
      bit open;
      open = 1'b0;
      @(posedge clk);
      for (int r = 0; r < NUM_RD; r++)
      if (rd_to_send[r].size() || rd_to_deliver[r].size()) open = 1'b1;
      for (int w = 0; w < NUM_WR; w++) if (wr_to_send[w].size() || wr_to_ack[w].size()) open = 1'b1;
      if (!open) break;
    end
    repeat (100) @(posedge clk);
    check_end();

    $display("reads %0d, writes %0d, failed read bursts %0d, failed write bursts %0d",
             reads_done_count, writes_acked, failed_read_bursts, failed_write_bursts);
    $display("max outstanding reads %0d, writes %0d, addresses taken after their data %0d",
             u_mem.max_reads_outstanding(), u_mem.max_writes_outstanding(), w_ahead_bursts);
    if (mode == "perf")
      $display(
          "RESULT dma_read_beats_per_cycle %.3f",
          real'(perf_beats - 1) / real'(perf_last_cycle - perf_first_cycle)
      );

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
