// Assertions on the wait list beside the issue stage.
module unv_cmd_wait_chk
  import unv_pkg::*;
  import unv_cmd_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic      [WAIT_ENTRIES-1:0]                   valid,
    input unv_wait_e [WAIT_ENTRIES-1:0]                   kind,
    input logic      [WAIT_ENTRIES-1:0][WAIT_ENTRIES-1:0] hits_entry,
    input logic      [WAIT_ENTRIES-1:0][LOCK_ENTRIES-1:0] hits_lock,
    input logic      [WAIT_ENTRIES-1:0][LOCK_BUCKETS-1:0] pending,
    input logic      [WAIT_ENTRIES-1:0]                   result_valid,
    input logic      [WAIT_ENTRIES-1:0]                   result_ok,
    input logic      [WAIT_ENTRIES-1:0]                   matched,
    input logic                                           park,
    input logic      [WAIT_ENTRIES-1:0]                   park_sel,
    input logic      [WAIT_ENTRIES-1:0]                   issue_sel,
    input logic      [WAIT_ENTRIES-1:0]                   fail_sel,
    input logic      [WAIT_ENTRIES-1:0]                   take_sel
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A park always finds a free entry
  assert property (park |-> !(&valid));
  assert property (!(|(park_sel & valid)));

  // The issue and the fail path take at most one entry each, never the same one
  assert property ($onehot0(issue_sel));
  assert property ($onehot0(fail_sel));
  assert property (!(|(issue_sel & fail_sel)));

  for (genvar i = 0; i < WAIT_ENTRIES; i++) begin : g_entry
    // An entry waits only on older entries, never on itself
    assert property (valid[i] |-> !hits_entry[i][i]);

    // What each kind waits for is over before it reaches the FTL
    assert property (issue_sel[i] && kind[i] == WAIT_WRITE |-> hits_entry[i] == '0
                     && hits_lock[i] == '0);
    assert property (issue_sel[i] |-> kind[i] != WAIT_LOCK);
    assert property (issue_sel[i] && kind[i] == WAIT_DRAIN |-> pending[i] == '0);
    assert property (issue_sel[i] && kind[i] == WAIT_PAIR |-> result_valid[i] && result_ok[i]);
    assert property (take_sel[i] |-> valid[i] && kind[i] == WAIT_LOCK && hits_entry[i] == '0
                     && hits_lock[i] == '0);

    // A matched command never reaches the FTL
    assert property (issue_sel[i] |-> !matched[i]);
  end

endmodule
