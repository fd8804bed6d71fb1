// =============================================================================
// tb_stats.sv : unit testbench of vtnr_stats against a plain count
// =============================================================================

module tb_stats;
  import vtnr_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned MAX_ERRORS = 1000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned WINDOW_WORDS = 256;

  // ===========================================================================
  // Clock, reset and unit
  // ===========================================================================

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  ctx_t       [NUM_CTX-1:0] ctx_table;
  logic                     rec_valid = 1'b0;
  logic                     rec_ready;
  block_rec_t               rec;
  logic                     cut_valid = 1'b0;
  logic       [  CTX_W-1:0] cut_ctx;
  logic                     cut;
  logic                     rd = 1'b0;
  logic       [        7:0] addr;
  logic       [       31:0] rdata;
  logic                     ready_event;

  always #5 clk = !clk;

  vtnr_stats u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_ctx_table      (ctx_table),
      .i_rec_valid      (rec_valid),
      .o_rec_ready      (rec_ready),
      .i_rec            (rec),
      .i_scene_cut_valid(cut_valid),
      .i_scene_cut_ctx  (cut_ctx),
      .i_scene_cut      (cut),
      .i_rd             (rd),
      .i_addr           (addr),
      .o_rdata          (rdata),
      .o_ready_event    (ready_event)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================

  typedef logic [WINDOW_WORDS-1:0][31:0] window_t;

  int unsigned errors = 0;
  int unsigned seed;
  int unsigned frames;
  window_t     expected_q      [$];
  int unsigned events_seen = 0;
  bit          reading = 1'b0;

  function automatic int depth_bits(depth_e depth);
    case (depth)
      DEPTH_8:  return 8;
      DEPTH_10: return 10;
      DEPTH_12: return 12;
      default:  return 16;
    endcase
  endfunction

  // Reads a word in the setup phase and returns it as the access phase shows it.
  task automatic read_word(input int unsigned word, output logic [31:0] data);
    @(negedge clk);
    rd   = 1'b1;
    addr = 8'(word);
    @(negedge clk);
    rd   = 1'b0;
    data = rdata;
  endtask

  window_t check_want;

  task automatic check_window(input string what);
    logic [31:0] data;
    int unsigned wrong = 0;
    for (int i = 0; i < WINDOW_WORDS; i++) begin
      read_word(i, data);
      if (data !== check_want[i]) begin
        if (wrong == 0)
          $display(
              "ERROR seed=%0d %s: word %0d expected 0x%08h got 0x%08h",
              seed,
              what,
              i,
              check_want[i],
              data
          );
        wrong++;
      end
    end
    if (wrong != 0) errors++;
  endtask

  // ===========================================================================
  // Frames
  // ===========================================================================

  task automatic send_frame(input int unsigned index);
    int unsigned ctx_index = index % NUM_CTX;
    ctx_t        ctx;
    int          blocks_x;
    int          blocks_y;
    int          shift;
    int unsigned hist                        [      64];
    int unsigned excl                        [NUM_REFS];
    int unsigned counted = 0;
    longint      sum_x = 0;
    longint      sum_y = 0;
    bit          frame_cut;
    window_t     want;

    // context of this frame
    ctx                  = '0;
    ctx.valid            = 1'b1;
    ctx.frame            = FRAME_W'(index * 3 + 1);
    ctx.cfg.block16      = 1'($urandom_range(0, 1));
    ctx.cfg.depth        = depth_e'($urandom_range(0, 3));
    ctx.ref_avail        = NUM_REFS'($urandom_range(0, 15));
    blocks_x             = $urandom_range(1, 9);
    blocks_y             = $urandom_range(2, 12);
    ctx.geom.blocks_x    = BX_W'(blocks_x);
    ctx.geom.blocks_y    = BY_W'(blocks_y);
    ctx_table[ctx_index] = ctx;
    shift                = (ctx.cfg.block16 ? 8 : 6) + depth_bits(ctx.cfg.depth) - 8;
    foreach (hist[b]) hist[b] = 0;
    foreach (excl[k]) excl[k] = 0;

    // scene cut, decided before the frame's last record
    frame_cut = 1'($urandom_range(0, 1));

    for (int by = 0; by < blocks_y; by++) begin
      for (int bx = 0; bx < blocks_x; bx++) begin
        block_rec_t                item;
        logic       [NUM_REFS-1:0] avail;
        bit                        last = (bx == blocks_x - 1) && (by == blocks_y - 1);

        item            = '0;
        item.ctx        = CTX_W'(ctx_index);
        item.bx         = BX_W'(bx);
        item.by         = BY_W'(by);
        item.frame_last = last;
        item.failed     = NUM_REFS'($urandom_range(0, 15)) & ctx.ref_avail;
        if ($urandom_range(0, 3) == 0) item.failed = '0;
        item.keep      = NUM_REFS'($urandom_range(0, 15)) & ctx.ref_avail;
        item.sad_valid = $urandom_range(0, 4) != 0;
        case ($urandom_range(
            0, 3
        ))
          0:       item.sad = SAD_W'($urandom_range(0, 255));
          1:       item.sad = SAD_W'($urandom_range(0, 1 << 16));
          2:       item.sad = SAD_W'($urandom_range(0, 1 << 20));
          default: item.sad = SAD_W'($urandom());
        endcase
        item.vec.x = vec_comp_t'($urandom_range(0, 128) - 64);
        item.vec.y = vec_comp_t'($urandom_range(0, 128) - 64);
        if ($urandom_range(0, 7) == 0) item.vec.x = 8'sh80;

        // reference count
        avail = ctx.ref_avail & ~item.failed;
        for (int k = 0; k < NUM_REFS; k++) if (avail[k] && !item.keep[k]) excl[k]++;
        if (avail[0] && item.sad_valid) begin
          int unsigned bin;
          bin = int'(item.sad) >> shift;
          hist[bin>63?63 : bin]++;
          counted++;
          sum_x += longint'(item.vec.x);
          sum_y += longint'(item.vec.y);
        end

        if (last) begin
          @(negedge clk);
          cut_valid = 1'b1;
          cut_ctx   = CTX_W'(ctx_index);
          cut       = frame_cut;
          @(negedge clk);
          cut_valid = 1'b0;
          // the window of the previous frame is read in full before this one
          // can replace it
          wait (!reading && events_seen == index);
        end

        // random gaps, then hold until taken
        repeat ($urandom_range(0, 3)) @(negedge clk);
        rec_valid = 1'b1;
        rec       = item;
        do @(posedge clk); while (!rec_ready);
        @(negedge clk);
        rec_valid = 1'b0;
        rec       = 'x;
      end
    end

    // expected window
    want = '0;
    for (int b = 0; b < 64; b++) want[b] = hist[b];
    for (int k = 0; k < NUM_REFS; k++) want[64+k] = excl[k];
    if (counted != 0) begin
      want[68][15:0]  = 16'(sum_x / longint'(counted));
      want[68][31:16] = 16'(sum_y / longint'(counted));
    end
    want[69][0]     = frame_cut;
    want[69][31:16] = ctx.frame;
    want[70]        = counted;
    expected_q.push_back(want);
  endtask

  // ===========================================================================
  // Window checks on every swap
  // ===========================================================================

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && ready_event) begin
        events_seen++;
        reading = 1'b1;
        if (expected_q.size() == 0) begin
          $display("ERROR seed=%0d STATS_READY with no finished frame", seed);
          errors++;
        end else begin
          check_want = expected_q.pop_front();
          check_window($sformatf("frame %0d", events_seen - 1));
        end
        reading = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 40;
    process::self().srandom(seed);
    ctx_table = '0;

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // the window reads zero before the first swap
    check_want = '0;
    check_window("after reset");

    for (int f = 0; f < int'(frames); f++) send_frame(f);
    wait (events_seen == frames && !reading);
    repeat (10) @(negedge clk);

    if (events_seen != frames) begin
      $display("ERROR seed=%0d %0d swaps for %0d frames", seed, events_seen, frames);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR seed=%0d watchdog after %0d cycles", seed, WATCHDOG_CYCLES);
    $display("TEST FAILED %0d errors", errors + 1);
    $fatal(1);
  end

  // error limit
  always @(posedge clk) begin
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1, "error limit reached");
    end
  end

endmodule
