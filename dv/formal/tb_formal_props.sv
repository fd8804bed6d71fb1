// =============================================================================
// tb_formal_props.sv : random drive of the proof property wrappers
// =============================================================================

module tb_formal_props;
  import vtnr_pkg::*;
  import vtnr_dma_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned RUN_CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = RUN_CYCLES + 1000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned PHASE_CYCLES = 500;
  localparam int unsigned SPLIT_SIDE_W = 2;
  localparam int unsigned ARB_SMALL = 3;
  localparam int unsigned ARB_READ = NUM_RD;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR seed %0d: watchdog after %0d cycles", seed, cycle);
      $fatal(1, "TEST FAILED watchdog");
    end
  end

  // ===========================================================================
  // Property wrappers
  // ===========================================================================

  // FIFOs at depths 1, 3 and 4
  logic [2:0]      fifo_valid;
  logic [2:0][3:0] fifo_data;
  logic [2:0]      fifo_ready;
  logic [2:0]      fifo_track;

  vtnr_fifo_props #(
      .WIDTH(4),
      .DEPTH(1)
  ) u_fifo_d1 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_valid[0]),
      .i_data (fifo_data[0]),
      .i_ready(fifo_ready[0]),
      .i_track(fifo_track[0])
  );

  vtnr_fifo_props #(
      .WIDTH(4),
      .DEPTH(3)
  ) u_fifo_d3 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_valid[1]),
      .i_data (fifo_data[1]),
      .i_ready(fifo_ready[1]),
      .i_track(fifo_track[1])
  );

  vtnr_fifo_props #(
      .WIDTH(4),
      .DEPTH(4)
  ) u_fifo_d4 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_valid[2]),
      .i_data (fifo_data[2]),
      .i_ready(fifo_ready[2]),
      .i_track(fifo_track[2])
  );

  // RAM FIFOs at depths 2, 3 and 16
  localparam int unsigned RAM_FIFOS = 3;

  logic [RAM_FIFOS-1:0]      ram_fifo_valid;
  logic [RAM_FIFOS-1:0][3:0] ram_fifo_data;
  logic [RAM_FIFOS-1:0]      ram_fifo_ready;
  logic [RAM_FIFOS-1:0]      ram_fifo_track;

  vtnr_fifo_ram_props #(
      .WIDTH(4),
      .DEPTH(2)
  ) u_ram_fifo_d2 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(ram_fifo_valid[0]),
      .i_data (ram_fifo_data[0]),
      .i_ready(ram_fifo_ready[0]),
      .i_track(ram_fifo_track[0])
  );

  vtnr_fifo_ram_props #(
      .WIDTH(4),
      .DEPTH(3)
  ) u_ram_fifo_d3 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(ram_fifo_valid[1]),
      .i_data (ram_fifo_data[1]),
      .i_ready(ram_fifo_ready[1]),
      .i_track(ram_fifo_track[1])
  );

  vtnr_fifo_ram_props #(
      .WIDTH(4),
      .DEPTH(16)
  ) u_ram_fifo_d16 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(ram_fifo_valid[2]),
      .i_data (ram_fifo_data[2]),
      .i_ready(ram_fifo_ready[2]),
      .i_track(ram_fifo_track[2])
  );

  // burst splitter
  logic                    split_req_valid;
  logic [      ADDR_W-1:0] split_req_addr;
  logic [ REQ_BEATS_W-1:0] split_req_beats;
  logic [SPLIT_SIDE_W-1:0] split_req_side;
  logic                    split_take;

  vtnr_dma_split_props #(
      .SIDE_W(SPLIT_SIDE_W)
  ) u_split (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req_valid(split_req_valid),
      .i_req_addr (split_req_addr),
      .i_req_beats(split_req_beats),
      .i_req_side (split_req_side),
      .i_take     (split_take)
  );

  // arbiters at 3 and at the read requester count
  logic [ARB_SMALL-1:0] arb_small_req;
  logic                 arb_small_take;
  logic [ ARB_READ-1:0] arb_read_req;
  logic                 arb_read_take;

  vtnr_dma_arb_props #(
      .N(ARB_SMALL)
  ) u_arb_small (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (arb_small_req),
      .i_take (arb_small_take)
  );

  vtnr_dma_arb_props #(
      .N(ARB_READ)
  ) u_arb_read (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (arb_read_req),
      .i_take (arb_read_take)
  );

  // pools: the small uneven one and the write DMA one
  logic       pool_small_issue;
  logic [1:0] pool_small_issue_id;
  logic       pool_small_done;
  logic [1:0] pool_small_done_id;
  logic       pool_write_issue;
  logic [1:0] pool_write_issue_id;
  logic       pool_write_done;
  logic [1:0] pool_write_done_id;

  vtnr_dma_pool_props u_pool_small (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_issue   (pool_small_issue),
      .i_issue_id(pool_small_issue_id),
      .i_done    (pool_small_done),
      .i_done_id (pool_small_done_id)
  );

  vtnr_dma_pool_props #(
      .N      (NUM_WR),
      .TOTAL  (MAX_WR_OUTSTANDING),
      .RESERVE('{default: 2}),
      .CAP    ('{default: 8})
  ) u_pool_write (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_issue   (pool_write_issue),
      .i_issue_id(pool_write_issue_id),
      .i_done    (pool_write_done),
      .i_done_id (pool_write_done_id)
  );

  // slot ring
  logic                        slots_alloc;
  logic        [   SLOT_W-1:0] slots_alloc_slot;
  logic        [  FRAME_W-1:0] slots_alloc_frame;
  logic        [     BY_W-1:0] slots_alloc_rows;
  logic        [NUM_SLOTS-1:0] slots_ref_held;
  logic                        slots_rd_issue;
  logic        [   SLOT_W-1:0] slots_rd_issue_slot;
  logic                        slots_rd_done;
  logic        [   SLOT_W-1:0] slots_rd_done_slot;
  logic                        slots_ack_valid;
  dma_wr_ack_t                 slots_ack;

  vtnr_seq_slots_props u_slots (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_alloc        (slots_alloc),
      .i_alloc_slot   (slots_alloc_slot),
      .i_alloc_frame  (slots_alloc_frame),
      .i_alloc_rows   (slots_alloc_rows),
      .i_ref_held     (slots_ref_held),
      .i_rd_issue     (slots_rd_issue),
      .i_rd_issue_slot(slots_rd_issue_slot),
      .i_rd_done      (slots_rd_done),
      .i_rd_done_slot (slots_rd_done_slot),
      .i_wr_ack_valid (slots_ack_valid),
      .i_wr_ack       (slots_ack)
  );

  // ===========================================================================
  // Random drive
  // ===========================================================================

  int unsigned push_pct;
  int unsigned pop_pct;
  int unsigned busy_pct;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic new_phase();
    push_pct = $urandom_range(10, 95);
    pop_pct  = $urandom_range(10, 95);
    busy_pct = $urandom_range(0, 100);
  endtask

  task automatic drive_idle();
    fifo_valid          = '0;
    fifo_ready          = '0;
    fifo_track          = '0;
    fifo_data           = '0;
    ram_fifo_valid      = '0;
    ram_fifo_ready      = '0;
    ram_fifo_track      = '0;
    ram_fifo_data       = '0;
    split_req_valid     = 1'b0;
    split_req_addr      = '0;
    split_req_beats     = REQ_BEATS_W'(1);
    split_req_side      = '0;
    split_take          = 1'b0;
    arb_small_req       = '0;
    arb_small_take      = 1'b0;
    arb_read_req        = '0;
    arb_read_take       = 1'b0;
    pool_small_issue    = 1'b0;
    pool_small_issue_id = '0;
    pool_small_done     = 1'b0;
    pool_small_done_id  = '0;
    pool_write_issue    = 1'b0;
    pool_write_issue_id = '0;
    pool_write_done     = 1'b0;
    pool_write_done_id  = '0;
    slots_alloc         = 1'b0;
    slots_alloc_slot    = '0;
    slots_alloc_frame   = '0;
    slots_alloc_rows    = '0;
    slots_ref_held      = '0;
    slots_rd_issue      = 1'b0;
    slots_rd_issue_slot = '0;
    slots_rd_done       = 1'b0;
    slots_rd_done_slot  = '0;
    slots_ack_valid     = 1'b0;
    slots_ack           = '0;
  endtask

  task automatic drive_fifos();
    for (int i = 0; i < 3; i++) begin
      fifo_valid[i] = chance(push_pct);
      fifo_ready[i] = chance(pop_pct);
      fifo_track[i] = chance(20);
      fifo_data[i]  = 4'($urandom);
    end
  endtask

  task automatic drive_ram_fifos();
    for (int i = 0; i < RAM_FIFOS; i++) begin
      ram_fifo_valid[i] = chance(push_pct);
      ram_fifo_ready[i] = chance(pop_pct);
      ram_fifo_track[i] = chance(20);
      ram_fifo_data[i]  = 4'($urandom);
    end
  endtask

  // requests start near page ends and often run past them
  task automatic drive_split();
    logic        [BEAT_ADDR_W-1:0] beat;
    int unsigned                   beats;

    split_req_valid = chance(push_pct);
    beat            = BEAT_ADDR_W'({$urandom, $urandom});
    if (chance(50)) begin
      beat[PAGE_OFFSET_W-1:0] = PAGE_OFFSET_W'(PAGE_BEATS - $urandom_range(1, 20));
    end
    case ($urandom_range(
        0, 3
    ))
      0:       beats = $urandom_range(1, 16);
      1:       beats = $urandom_range(17, 64);
      2:       beats = 256;
      default: beats = $urandom_range(1, 256);
    endcase
    split_req_addr  = {beat, BEAT_SHIFT'(0)};
    split_req_beats = REQ_BEATS_W'(beats);
    split_req_side  = SPLIT_SIDE_W'($urandom);
    split_take      = u_split.o_valid && chance(pop_pct);
  endtask

  // a requester mostly keeps asking until it is granted
  task automatic drive_arbs();
    for (int i = 0; i < ARB_SMALL; i++) begin
      if (!arb_small_req[i] || chance(5)) begin
        arb_small_req[i] = chance(busy_pct);
      end
    end
    for (int i = 0; i < ARB_READ; i++) begin
      if (!arb_read_req[i] || chance(5)) begin
        arb_read_req[i] = chance(busy_pct);
      end
    end
    arb_small_take = chance(pop_pct);
    arb_read_take  = chance(pop_pct);
  endtask

  task automatic release_arbs();
    for (int i = 0; i < ARB_SMALL; i++) begin
      if (arb_small_take && u_arb_small.o_grant[i] && chance(70)) arb_small_req[i] = 1'b0;
    end
    for (int i = 0; i < ARB_READ; i++) begin
      if (arb_read_take && u_arb_read.o_grant[i] && chance(70)) arb_read_req[i] = 1'b0;
    end
  endtask

  task automatic drive_pools();
    int unsigned id;

    id                  = $urandom_range(0, 2);
    pool_small_issue    = u_pool_small.o_allow[id] && chance(push_pct);
    pool_small_issue_id = 2'(id);
    id                  = $urandom_range(0, 2);
    pool_small_done     = (u_pool_small.model_count_r[id] != '0) && chance(pop_pct);
    pool_small_done_id  = 2'(id);

    id                  = $urandom_range(0, NUM_WR - 1);
    pool_write_issue    = u_pool_write.o_allow[id] && chance(push_pct);
    pool_write_issue_id = 2'(id);
    id                  = $urandom_range(0, NUM_WR - 1);
    pool_write_done     = (u_pool_write.model_count_r[id] != '0) && chance(pop_pct);
    pool_write_done_id  = 2'(id);
  endtask

  task automatic drive_slot_holds();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (chance(3)) slots_ref_held[s] = ~slots_ref_held[s];
    end
  endtask

  // acknowledgements follow row order per requester, as the DMA reports them
  task automatic drive_slots();
    int unsigned slot;
    int unsigned requester;

    slot = $urandom_range(0, NUM_SLOTS - 1);
    slots_alloc = u_slots.o_slot_free[slot] && chance(30);
    slots_alloc_slot = SLOT_W'(slot);
    slots_alloc_frame = FRAME_W'($urandom);
    slots_alloc_rows = BY_W'($urandom_range(0, 4));

    slot = $urandom_range(0, NUM_SLOTS - 1);
    slots_rd_issue = (32'(u_slots.model_reads_r[slot]) < MAX_RD_OUTSTANDING + 1) &&
        chance(push_pct / 2);
    slots_rd_issue_slot = SLOT_W'(slot);
    slot = $urandom_range(0, NUM_SLOTS - 1);
    slots_rd_done = chance(pop_pct) && (u_slots.model_reads_r[slot] != '0 ||
                                        (slots_rd_issue && slots_rd_issue_slot == SLOT_W'(slot)));
    slots_rd_done_slot = SLOT_W'(slot);

    slot = $urandom_range(0, NUM_SLOTS - 1);
    requester = $urandom_range(0, NUM_WR - 1);
    slots_ack = '0;
    slots_ack.slot = SLOT_W'(slot);
    slots_ack.requester = 2'(requester);
    slots_ack.row = u_slots.model_acks_r[slot][requester];
    slots_ack.row_last = u_slots.write_open[slot] && chance(70) &&
        (u_slots.model_acks_r[slot][requester] != u_slots.model_rows_r[slot]);
    slots_ack.error = chance(5);
    slots_ack.resp = slots_ack.error ? 2'b10 : 2'b00;
    slots_ack_valid = u_slots.write_open[slot] && chance(60);
  endtask

  // ===========================================================================
  // Checks at the end
  // ===========================================================================

  function automatic int unsigned property_failures();
    return u_fifo_d1.failures + u_fifo_d3.failures + u_fifo_d4.failures +
        u_ram_fifo_d2.failures + u_ram_fifo_d3.failures + u_ram_fifo_d16.failures + u_split.failures +
        u_arb_small.failures + u_arb_read.failures + u_pool_small.failures +
        u_pool_write.failures + u_slots.failures;
  endfunction

  task automatic check_reached(bit reached, string what);
    if (!reached) begin
      errors++;
      $display("ERROR seed %0d: never reached %s", seed, what);
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    drive_idle();
    new_phase();

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned step = 0; step < RUN_CYCLES; step++) begin
      @(negedge clk);
      if (step % PHASE_CYCLES == 0) new_phase();

      // one reset in the middle of traffic
      rst_n = !(step >= RUN_CYCLES / 2 && step < RUN_CYCLES / 2 + RESET_CYCLES);
      if (!rst_n) begin
        drive_idle();
        continue;
      end

      release_arbs();
      drive_slot_holds();
      #1;
      drive_fifos();
      drive_ram_fifos();
      drive_split();
      drive_arbs();
      drive_pools();
      drive_slots();
    end

    @(negedge clk);
    drive_idle();
    @(negedge clk);

    errors += property_failures();
    check_reached(u_fifo_d1.tokens_checked > 10, "tracked tokens through the depth 1 FIFO");
    check_reached(u_fifo_d3.tokens_checked > 10, "tracked tokens through the depth 3 FIFO");
    check_reached(u_fifo_d4.tokens_checked > 10, "tracked tokens through the depth 4 FIFO");
    check_reached(u_ram_fifo_d2.tokens_checked > 10, "tracked tokens through the depth 2 RAM FIFO");
    check_reached(u_ram_fifo_d3.tokens_checked > 10, "tracked tokens through the depth 3 RAM FIFO");
    check_reached(u_ram_fifo_d16.tokens_checked > 10,
                  "tracked tokens through the depth 16 RAM FIFO");
    check_reached(u_ram_fifo_d3.full_cycles > 0, "a full depth 3 RAM FIFO");
    check_reached(u_ram_fifo_d16.full_cycles > 0, "a full depth 16 RAM FIFO");
    check_reached(u_split.requests_done > 100, "completed splitter requests");
    check_reached(u_arb_small.longest_wait == ARB_SMALL - 1, "the longest wait at 3 requesters");
    check_reached(u_arb_read.longest_wait == ARB_READ - 1, "the longest wait at 6 requesters");
    check_reached(u_pool_small.full_cycles > 0, "a full small pool");
    check_reached(u_pool_write.full_cycles > 0, "a full write pool");
    check_reached(u_slots.slot_reuses > 10, "slot reuse");

    $display("seed %0d: fifo tokens %0d %0d %0d, split requests %0d, slot reuses %0d", seed,
             u_fifo_d1.tokens_checked, u_fifo_d3.tokens_checked, u_fifo_d4.tokens_checked,
             u_split.requests_done, u_slots.slot_reuses);
    $display("seed %0d: RAM fifo tokens %0d %0d %0d, full cycles %0d %0d", seed,
             u_ram_fifo_d2.tokens_checked, u_ram_fifo_d3.tokens_checked,
             u_ram_fifo_d16.tokens_checked, u_ram_fifo_d3.full_cycles,
             u_ram_fifo_d16.full_cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
