// =============================================================================
// tb_median.sv : unit testbench of vtnr_median against a plain sort
// =============================================================================

module tb_median;
  import vtnr_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned WATCHDOG_CYCLES = 2000;
  localparam int unsigned RESET_CYCLES = 4;

  localparam int unsigned PHASE_EQUAL = 0;
  localparam int unsigned PHASE_COUNTS = 1;
  localparam int unsigned PHASE_EXTREME = 2;
  localparam int unsigned PHASE_RANDOM = 3;

  localparam int unsigned EQUAL_VECTORS = 512;
  localparam int unsigned COUNT_VECTORS = 4096;
  localparam int unsigned EXTREME_VECTORS = 4096;

  // ===========================================================================
  // Vector and reference
  // ===========================================================================

  typedef struct {
    int unsigned                      index;
    logic [PIXEL_W-1:0]               cur;
    logic [NUM_REFS-1:0][PIXEL_W-1:0] cand;
    logic [NUM_REFS-1:0]              cand_valid;
    logic [PIXEL_W-1:0]               median;
  } vector_t;

  class median_vectors;
    int unsigned count;

    function new();
      count = 0;
    endfunction

    static function logic [PIXEL_W-1:0] sorted_median(vector_t v);
      int unsigned values[$];
      int unsigned swap;
      int unsigned n;

      values.push_back(v.cur);
      for (int k = 0; k < NUM_REFS; k++) if (v.cand_valid[k]) values.push_back(v.cand[k]);
      n = values.size();
      for (int i = 0; i < int'(n); i++) begin
        for (int j = 0; j < int'(n) - 1 - i; j++) begin
          if (values[j] > values[j+1]) begin
            swap        = values[j];
            values[j]   = values[j+1];
            values[j+1] = swap;
          end
        end
      end
      if (n % 2 == 1) return PIXEL_W'(values[(n-1)/2]);
      return PIXEL_W'((values[n/2-1] + values[n/2] + 1) >> 1);
    endfunction

    function int unsigned phase_of(int unsigned index);
      if (index < EQUAL_VECTORS) return PHASE_EQUAL;
      if (index < EQUAL_VECTORS + COUNT_VECTORS) return PHASE_COUNTS;
      if (index < EQUAL_VECTORS + COUNT_VECTORS + EXTREME_VECTORS) return PHASE_EXTREME;
      return PHASE_RANDOM;
    endfunction

    function logic [PIXEL_W-1:0] extreme();
      case ($urandom_range(
          0, 5
      ))
        0:       return 16'h0000;
        1:       return 16'h0001;
        2:       return 16'h7FFF;
        3:       return 16'h8000;
        4:       return 16'hFFFE;
        default: return 16'hFFFF;
      endcase
    endfunction

    // random value, often from a narrow band so that ties are common
    function logic [PIXEL_W-1:0] sample (int unsigned band_low, int unsigned band_high);
      if ($urandom_range(0, 3) == 0) return PIXEL_W'($urandom());
      return PIXEL_W'($urandom_range(band_low, band_high));
    endfunction

    function vector_t next();
      vector_t     v;
      int unsigned band_low;

      v.index = count;
      case (phase_of(
          count
      ))
        PHASE_EQUAL: begin
          v.cur = count % 3 == 0 ? 16'h0000 : (count % 3 == 1 ? 16'hFFFF : PIXEL_W'($urandom()));
          for (int k = 0; k < NUM_REFS; k++) v.cand[k] = v.cur;
          v.cand_valid = count % 2 == 0 ? 4'hF : NUM_REFS'($urandom());
        end
        PHASE_COUNTS: begin
          band_low = $urandom_range(0, 65535 - 8);
          v.cur = sample (band_low, band_low + 8);
          for (int k = 0; k < NUM_REFS; k++) v.cand[k] = sample (band_low, band_low + 8);
          v.cand_valid = NUM_REFS'(count % 16);
        end
        PHASE_EXTREME: begin
          v.cur = extreme();
          for (int k = 0; k < NUM_REFS; k++) v.cand[k] = extreme();
          v.cand_valid = NUM_REFS'($urandom());
        end
        default: begin
          band_low = $urandom_range(0, 65535 - 64);
          v.cur = sample (band_low, band_low + 64);
          for (int k = 0; k < NUM_REFS; k++) v.cand[k] = sample (band_low, band_low + 64);
          v.cand_valid = NUM_REFS'($urandom());
        end
      endcase

      // invalid candidates carry garbage the design must ignore
      for (int k = 0; k < NUM_REFS; k++) if (!v.cand_valid[k]) v.cand[k] = PIXEL_W'($urandom());
      v.median = sorted_median(v);
      count++;
      return v;
    endfunction
  endclass

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic                             advance;
  logic                             in_valid;
  logic [ PIXEL_W-1:0]              cur;
  logic [NUM_REFS-1:0][PIXEL_W-1:0] cand;
  logic [NUM_REFS-1:0]              cand_valid;
  logic                             out_valid;
  logic [ PIXEL_W-1:0]              median;

  always #1 clk = ~clk;

  vtnr_median u_median (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_advance   (advance),
      .i_valid     (in_valid),
      .i_mean      (1'b0),
      .i_cur       (cur),
      .i_cand      (cand),
      .i_cand_valid(cand_valid),
      .o_valid     (out_valid),
      .o_median    (median)
  );

  // ===========================================================================
  // Stimulus and scoreboard
  // ===========================================================================

  median_vectors gen;
  vector_t       pending;
  vector_t       expected              [$];
  int unsigned   seed = 1;
  int unsigned   num_vectors = 20000;
  int unsigned   stall_percent = 25;
  int unsigned   mid_reset_at;
  int unsigned   errors = 0;
  int unsigned   sent = 0;
  int unsigned   received = 0;
  int unsigned   lost_in_reset = 0;
  int unsigned   idle_cycles = 0;
  int unsigned   reset_left = 0;
  bit            pending_full = 1'b0;
  bit            mid_reset_done = 1'b0;
  bit            in_reset = 1'b0;
  bit            done = 1'b0;

  task automatic report(string what);
    errors++;
    if (errors <= 10) $display("ERROR seed %0d: %s", seed, what);
  endtask

  // Inputs are taken and outputs consumed on every edge with i_advance high.
  // While i_advance is low the inputs change freely, which the design must
  // ignore.
  always @(posedge clk) begin
    vector_t got;

    // the output register clears at the first reset edge, so check from the second
    if (!rst_n) begin
      if (out_valid && in_reset) report("o_valid high while in reset");
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;
      if (advance && out_valid) begin
        if (expected.size() == 0) begin
          report($sformatf("output %0d with nothing outstanding, median %0d", received, median));
        end else begin
          got = expected.pop_front();
          if (median !== got.median)
            report($sformatf(
                   "vector %0d: cur %0d cand %0d %0d %0d %0d valid %b: expected %0d got %0d",
                   got.index,
                   got.cur,
                   got.cand[0],
                   got.cand[1],
                   got.cand[2],
                   got.cand[3],
                   got.cand_valid,
                   got.median,
                   median
                   ));
        end
        received++;
        idle_cycles = 0;
      end
      if (advance && in_valid) begin
        expected.push_back(pending);
        pending_full = 1'b0;
        sent++;
      end
    end

    if (expected.size() > 0) idle_cycles++;
    if (idle_cycles > WATCHDOG_CYCLES)
      $fatal(
          1, "watchdog: no output for %0d cycles, %0d outstanding", idle_cycles, expected.size()
      );
  end

  // next inputs, on the falling edge so the design samples stable values
  always @(negedge clk) begin
    if (reset_left > 0) begin
      // garbage inputs during reset, none after it
      reset_left--;
      rst_n      = reset_left == 0;
      advance    = 1'b1;
      in_valid   = reset_left != 0;
      cur        = PIXEL_W'($urandom());
      cand       = {$urandom(), $urandom()};
      cand_valid = NUM_REFS'($urandom());
    end else if (!done && !mid_reset_done && sent == mid_reset_at && sent > 0 && !pending_full)
    begin
      // a reset in the middle of traffic drops everything in flight
      mid_reset_done = 1'b1;
      lost_in_reset  = expected.size();
      expected.delete();
      rst_n      = 1'b0;
      reset_left = RESET_CYCLES;
    end else if (!done) begin
      if (!pending_full && sent < num_vectors) begin
        pending      = gen.next();
        pending_full = 1'b1;
      end
      advance  = sent < 1000 ? 1'b1 : $urandom_range(0, 99) >= stall_percent;
      in_valid = pending_full && $urandom_range(0, 9) != 0;
      if (in_valid) begin
        cur        = pending.cur;
        cand       = pending.cand;
        cand_valid = pending.cand_valid;
      end else begin
        cur        = PIXEL_W'($urandom());
        cand       = {$urandom(), $urandom()};
        cand_valid = NUM_REFS'($urandom());
      end
      if (!advance) begin
        in_valid   = $urandom_range(0, 1) == 1;
        cur        = PIXEL_W'($urandom());
        cand       = {$urandom(), $urandom()};
        cand_valid = NUM_REFS'($urandom());
      end
      if (sent >= num_vectors && expected.size() == 0) done = 1'b1;
    end else begin
      advance  = 1'b1;
      in_valid = 1'b0;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("vectors=%d", num_vectors));
    void'($value$plusargs("stall=%d", stall_percent));
    process::self().srandom(seed);
    gen          = new();
    mid_reset_at = num_vectors / 2;
    advance      = 1'b0;
    in_valid     = 1'b0;
    cur          = '0;
    cand         = '0;
    cand_valid   = '0;
    reset_left   = RESET_CYCLES;

    wait (done);
    repeat (20) @(posedge clk);

    if (received + lost_in_reset != sent)
      report($sformatf(
             "%0d vectors sent, %0d received, %0d lost in reset", sent, received, lost_in_reset));
    $display("vectors sent %0d, received %0d, lost in the mid-run reset %0d", sent, received,
             lost_in_reset);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
