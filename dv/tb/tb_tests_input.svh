// =============================================================================
// tb_tests_input.svh : tests of the video input's start and flow rules
// =============================================================================

// runs the named test and sets known, or leaves known clear for another name
task automatic run_input_test(string name, output bit known);
  known = 1'b0;
endtask
