// =============================================================================
// tb_tests_ports.svh : tests of port-level rules of the stream and memory
// =============================================================================

// runs the named test and sets known, or leaves known clear for another name
task automatic run_port_test(string name, output bit known);
  known = 1'b0;
  run_input_test(name, known);
endtask

`include "tb_tests_input.svh"
