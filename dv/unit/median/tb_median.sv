// =============================================================================
// tb_median.sv : unit testbench of vtnr_median, median and mean
// =============================================================================

module tb_median;
  import vtnr_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned WATCHDOG_CYCLES = 2000;
  localparam int unsigned MAX_ERRORS = 1000;
  localparam int unsigned RESET_CYCLES = 4;

  localparam int unsigned PHASE_EQUAL = 0;
  localparam int unsigned PHASE_COUNTS = 1;
  localparam int unsigned PHASE_EXTREME = 2;
  localparam int unsigned PHASE_RANDOM = 3;

  localparam int unsigned TRAFFIC_MEDIAN = 0;
  localparam int unsigned TRAFFIC_SWEEP = 1;
  localparam int unsigned TRAFFIC_MIXED = 2;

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
    logic                             mean;
    int unsigned                      count;
    int unsigned                      sum;
    logic [PIXEL_W-1:0]               median;
  } vector_t;

  class median_vectors;
    int unsigned count;
    int unsigned traffic;
    int unsigned sweep_count;  // candidates per vector, 1 to 5
    int unsigned sweep_sum;  // next sum of the sweep
    int unsigned mean_percent;

    function new(int unsigned traffic);
      this.traffic = traffic;
      count        = 0;
      sweep_count  = 1;
      sweep_sum    = 0;
      mean_percent = 50;
    endfunction

    // floor((2S + n) / (2n)), the mean rounded half up
    static function logic [PIXEL_W-1:0] rounded_mean(int unsigned sum, int unsigned n);
      return PIXEL_W'((2 * longint'(sum) + n) / (2 * n));
    endfunction

    static function void tally(vector_t v, output int unsigned n, output int unsigned sum);
      n   = 1;
      sum = v.cur;
      for (int k = 0; k < NUM_REFS; k++) begin
        if (v.cand_valid[k]) begin
          n++;
          sum += v.cand[k];
        end
      end
    endfunction

    static function logic [PIXEL_W-1:0] expected(vector_t v);
      int unsigned n;
      int unsigned sum;
      if (!v.mean) return sorted_median(v);
      tally(v, n, sum);
      return rounded_mean(sum, n);
    endfunction

    // n values of at most 65535 that add up to sum, in random order
    function void split_sum(int unsigned sum, int unsigned n, output int unsigned values[$]);
      int unsigned left;
      int unsigned low;
      int unsigned high;
      int unsigned swap;
      int unsigned pick;
      values.delete();
      left = sum;
      for (int i = 0; i < int'(n); i++) begin
        high = left < 65535 ? left : 65535;
        low  = left > 65535 * (n - 1 - i) ? left - 65535 * (n - 1 - i) : 0;
        case ($urandom_range(0, 3))
          0:       pick = low;
          1:       pick = high;
          default: pick = $urandom_range(low, high);
        endcase
        values.push_back(pick);
        left -= pick;
      end
      for (int i = int'(n) - 1; i > 0; i--) begin
        int j = $urandom_range(0, i);
        swap      = values[i];
        values[i] = values[j];
        values[j] = swap;
      end
    endfunction

    // a vector of n candidates with sum S, on a random choice of valid references
    function vector_t sweep_vector(int unsigned sum, int unsigned n);
      vector_t     v;
      int unsigned values[$];
      int          order [NUM_REFS];
      split_sum(sum, n, values);
      v.cur        = PIXEL_W'(values[0]);
      v.cand_valid = '0;
      for (int k = 0; k < NUM_REFS; k++) order[k] = k;
      order.shuffle();
      for (int k = 0; k < NUM_REFS; k++) v.cand[k] = PIXEL_W'($urandom());
      for (int i = 1; i < int'(n); i++) begin
        v.cand[order[i-1]]       = PIXEL_W'(values[i]);
        v.cand_valid[order[i-1]] = 1'b1;
      end
      return v;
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

      if (traffic == TRAFFIC_SWEEP) begin
        v       = sweep_vector(sweep_sum, sweep_count);
        v.index = count;
        v.mean  = 1'b1;
        sweep_sum++;
        count++;
        tally(v, v.count, v.sum);
        v.median = expected(v);
        return v;
      end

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
      v.mean = traffic == TRAFFIC_MIXED && $urandom_range(0, 99) < mean_percent;
      tally(v, v.count, v.sum);
      v.median = expected(v);
      count++;
      return v;
    endfunction
  endclass

  // ===========================================================================
  // Cover points
  // ===========================================================================

  class median_coverage;
    int unsigned count;
    bit          mean;
    bit          changed;

    covergroup cg_median_pixel;
      cp_count: coverpoint count {bins one = {1}; bins two = {2}; bins three = {3};
        bins four = {4}; bins five = {5};}
      cp_mode: coverpoint mean {bins median = {0}; bins mean = {1};}
      cp_changed: coverpoint changed {bins same = {0}; bins change = {1};}
      x_count_mode: cross cp_count, cp_mode;
      x_mode_changed: cross cp_mode, cp_changed;
    endgroup

    function new();
      cg_median_pixel = new();
    endfunction

    function void sample_pixel(vector_t v, bit changed);
      count        = v.count;
      mean         = v.mean;
      this.changed = changed;
      cg_median_pixel.sample();
    endfunction
  endclass

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic                             advance;
  logic                             in_valid;
  logic                             mean;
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
      .i_mean      (mean),
      .i_cur       (cur),
      .i_cand      (cand),
      .i_cand_valid(cand_valid),
      .o_valid     (out_valid),
      .o_median    (median)
  );

  // ===========================================================================
  // Stimulus and scoreboard
  // ===========================================================================

  median_vectors  gen;
  median_coverage cov;
  vector_t        pending;
  vector_t       expected              [$];
  int unsigned   seed = 1;
  int unsigned   num_vectors = 20000;
  int unsigned   stall_percent = 25;
  int unsigned   traffic = TRAFFIC_MEDIAN;
  int unsigned   sum_low = 0;
  int unsigned   sum_high = 0;
  int unsigned   checked[2][6];  // by mode and count
  int unsigned   mode_changes = 0;
  bit            last_mean = 1'b0;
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
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED %0d errors, stopped after %0d vectors out", errors, received);
      $fatal(1, "error limit reached");
    end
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
          checked[got.mean][got.count]++;
          if (received > 0 && got.mean != last_mean) mode_changes++;
          cov.sample_pixel(got, received > 0 && got.mean != last_mean);
          last_mean = got.mean;
          if (median !== got.median)
            report($sformatf(
                   "vector %0d %s n %0d sum %0d: cur %0d cand %0d %0d %0d %0d valid %b: expected %0d got %0d",
                   got.index,
                   got.mean ? "mean" : "median",
                   got.count,
                   got.sum,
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
    if (idle_cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED %0d errors, watchdog: no output for %0d cycles, %0d outstanding",
               errors, idle_cycles, expected.size());
      $fatal(1, "cycle watchdog expired");
    end
  end

  // next inputs, on the falling edge so the design samples stable values
  always @(negedge clk) begin
    if (reset_left > 0) begin
      // garbage inputs during reset, none after it
      reset_left--;
      rst_n      = reset_left == 0;
      advance    = 1'b1;
      in_valid   = reset_left != 0;
      mean       = 1'($urandom());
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
        mean       = pending.mean;
        cur        = pending.cur;
        cand       = pending.cand;
        cand_valid = pending.cand_valid;
      end else begin
        mean       = 1'($urandom());
        cur        = PIXEL_W'($urandom());
        cand       = {$urandom(), $urandom()};
        cand_valid = NUM_REFS'($urandom());
      end
      if (!advance) begin
        in_valid   = $urandom_range(0, 1) == 1;
        mean       = 1'($urandom());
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
    string traffic_name;
    int unsigned sweep_count;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("vectors=%d", num_vectors));
    void'($value$plusargs("stall=%d", stall_percent));
    if (!$value$plusargs("traffic=%s", traffic_name)) traffic_name = "median";
    process::self().srandom(seed);
    case (traffic_name)
      "median": traffic = TRAFFIC_MEDIAN;
      "sweep":  traffic = TRAFFIC_SWEEP;
      "mixed":  traffic = TRAFFIC_MIXED;
      default:  $fatal(1, "unknown traffic %s", traffic_name);
    endcase
    gen = new(traffic);
    cov = new();
    foreach (checked[m, n]) checked[m][n] = 0;
    mid_reset_at = num_vectors / 2;

    // every sum of one count, sum_low to sum_high, once each and in order
    if (traffic == TRAFFIC_SWEEP) begin
      if (!$value$plusargs("count=%d", sweep_count)) sweep_count = 1;
      if (sweep_count < 1 || sweep_count > 5) $fatal(1, "count %0d outside 1 to 5", sweep_count);
      if (!$value$plusargs("sum_low=%d", sum_low)) sum_low = 0;
      if (!$value$plusargs("sum_high=%d", sum_high)) sum_high = 65535 * sweep_count;
      if (sum_high > 65535 * sweep_count) sum_high = 65535 * sweep_count;
      gen.sweep_count = sweep_count;
      gen.sweep_sum   = sum_low;
      num_vectors     = sum_high - sum_low + 1;
      mid_reset_at    = '1;
    end
    if (traffic == TRAFFIC_MIXED) gen.mean_percent = $urandom_range(20, 80);

    advance      = 1'b0;
    in_valid     = 1'b0;
    mean         = 1'b0;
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
    for (int m = 0; m < 2; m++)
      $display("%s checked by count 1 to 5: %0d %0d %0d %0d %0d, mode changes %0d",
               m ? "mean  " : "median", checked[m][1], checked[m][2], checked[m][3],
               checked[m][4], checked[m][5], mode_changes);

    // goals
    if (traffic == TRAFFIC_SWEEP) begin
      if (checked[1][gen.sweep_count] != sum_high - sum_low + 1)
        report($sformatf("sweep checked %0d sums of count %0d, %0d needed",
                         checked[1][gen.sweep_count], gen.sweep_count, sum_high - sum_low + 1));
    end else begin
      for (int n = 1; n <= 5; n++) begin
        if (checked[0][n] == 0) report($sformatf("goal not reached: no median of count %0d", n));
        if (traffic == TRAFFIC_MIXED && checked[1][n] == 0)
          report($sformatf("goal not reached: no mean of count %0d", n));
      end
      if (traffic == TRAFFIC_MIXED && mode_changes < num_vectors / 8)
        report($sformatf("goal not reached: %0d mode changes", mode_changes));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
