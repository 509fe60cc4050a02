// Small test files that share one Verilator build: FUA, firmware registers, max read request
// sizes, events and short packets, and the SGL and many-command throughput runs
`include "unv_tb_fua_tests.svh"
`include "unv_tb_fwregs_tests.svh"
`include "unv_tb_mrrs_tests.svh"
`include "unv_tb_event_tests.svh"
`include "unv_tb_xlat_tests.svh"

function automatic bit is_misc_test(input string name);
  return is_fua_test(name) || is_fwregs_test(name) || is_mrrs_test(name) ||
      is_event_test(name) || is_xlat_test(name);
endfunction

task automatic run_misc_test(input string name);
  if (is_fua_test(name)) run_fua_test(name);
  else if (is_fwregs_test(name)) run_fwregs_test(name);
  else if (is_mrrs_test(name)) run_mrrs_test(name);
  else if (is_event_test(name)) run_event_test(name);
  else run_xlat_test(name);
endtask
