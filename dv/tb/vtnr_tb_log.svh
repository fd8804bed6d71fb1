// =============================================================================
// vtnr_tb_log.svh : error count and messages of one run
// =============================================================================

class vtnr_tb_log;

  static string       test_name  = "";
  static int unsigned seed       = 0;
  static int unsigned errors     = 0;
  static int unsigned missed     = 0;
  static int unsigned max_print  = 40;
  static int unsigned max_errors = 1000;
  static bit          verbose    = 1'b0;

  static function void error(string msg);
    errors++;
    if (errors <= max_print)
      $display("ERROR %0t test=%s seed=%0d: %s", $time, test_name, seed, msg);
    else if (errors == max_print + 1) $display("ERROR further messages suppressed");
    if (errors >= max_errors) begin
      $display("TEST FAILED %0d errors, stopped at %0t", errors, $time);
      $fatal(1, "error limit reached");
    end
  endfunction

  // A target judged on a RESULT line counts as an error and as a missed
  // target, so the closing line can tell it from every other error.
  static function void target_missed(string msg);
    missed++;
    error({"target missed: ", msg});
  endfunction

  static function void info(string msg);
    $display("INFO  %0t %s", $time, msg);
  endfunction

  // String literals of unequal length in a conditional expression are padded
  // by some simulators, so verdict words are chosen with if statements.
  static function string verdict(bit judged, bit ok);
    if (!judged) return "REPORTED";
    if (ok) return "PASS";
    return "FAIL";
  endfunction

  static function void debug(string msg);
    if (verbose) $display("DEBUG %0t %s", $time, msg);
  endfunction

endclass
