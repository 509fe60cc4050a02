// Waiting commands, aborts, firmware SGL transfers and SGL faults: three test files that share
// one Verilator build, since each is small next to a build of the whole testbench
`include "unv_tb_park_tests.svh"
`include "unv_tb_gap_tests.svh"
`include "unv_tb_formal_tests.svh"

function automatic bit is_wait_test(input string name);
  return is_park_test(name) || is_gap_test(name) || is_formal_test(name);
endfunction

task automatic run_wait_test(input string name);
  if (is_park_test(name)) run_park_test(name);
  else if (is_gap_test(name)) run_gap_test(name);
  else run_formal_test(name);
endtask
