// =============================================================================
// tb_model_predict.sv : hand-worked coarse predictions and penalties
// =============================================================================

module tb_model_predict;
  import vtnr_model_pkg::*;

  int unsigned errors = 0;

  class predict_probe extends vtnr_model;

    // Winners in raster order, x of 99 for a lost coarse result, each
    // checked against the prediction the block sees first.
    function void run(string name, int blocks_x, int winner_x[], int winner_y[], int want_x[],
                      int want_y[]);
      int pred_x;
      int pred_y;

      coarse_row_x = new[blocks_x];
      coarse_row_y = new[blocks_x];
      foreach (winner_x[b]) begin
        predict_coarse(b % blocks_x, b / blocks_x, blocks_x, pred_x, pred_y);
        if (pred_x != want_x[b] || pred_y != want_y[b]) begin
          errors++;
          $display("ERROR %s block %0d: prediction (%0d, %0d), expected (%0d, %0d)", name, b,
                   pred_x, pred_y, want_x[b], want_y[b]);
        end
        keep_coarse(b % blocks_x, winner_x[b], winner_y[b], winner_x[b] == 99);
      end
    endfunction

  endclass

  function automatic void check_pen(int unsigned penalty, int unsigned depth_code, int samples,
                                    longint unsigned want);
    vtnr_model_cfg   cfg = new();
    longint unsigned got;

    cfg.penalty    = penalty;
    cfg.depth_code = depth_code;
    got            = vtnr_model::coarse_penalty(cfg, samples);
    if (got != want) begin
      errors++;
      $display("ERROR Pen of PENALTY %0d, depth code %0d, N %0d: %0d, expected %0d", penalty,
               depth_code, samples, got, want);
    end
  endfunction

  initial begin
    predict_probe probe = new();

    // first row from the left, a lost block as (0, 0), then the median with
    // the block above standing in beyond each edge
    probe.run("four columns", 4,
              '{3, 99, 2, -4, 1, 4, 99, 5},
              '{-1, 7, 2, 1, 1, -3, 6, 5},
              '{0, 3, 0, 2, 3, 1, 2, -4},
              '{0, -1, 0, 2, -1, 1, 1, 1});

    // one column, where the prediction is the block above
    probe.run("one column", 1, '{-6, 99, 2}, '{5, 3, -2}, '{0, -6, 0}, '{0, 5, 0});

    // depth and support scaling
    check_pen(5, 0, 16, 5);
    check_pen(5, 1, 32, 40);
    check_pen(5, 3, 16, 1280);
    check_pen(255, 3, 32, 130560);
    check_pen(0, 2, 32, 0);

    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
