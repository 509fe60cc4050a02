// Assertions on the issue stage, the fused hold and the completions without the FTL.
module unv_cmd_issue_chk
  import unv_pkg::*;
  import unv_cmd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              issue_load,
    input logic              issue_hold,
    input logic              hold_issue,
    input unv_fuse_e         issue_fuse,
    input logic              issue_counted,
    input logic              lock_overlap,
    input logic              lock_drained,
    input logic              lock_drain_state,
    input logic              hold_await,
    input logic              fail_valid,
    input logic              fail_ready,
    input logic [CTX_W-1:0]  fail_ctx,
    input unv_status_t       fail_status,
    input logic [31:0]       fail_dw0
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A Write or Write Zeroes never passes a held entry it overlaps
  assert property (issue_load && issue_fuse == FUSE_NONE && issue_counted |-> !lock_overlap);

  // A Compare leaves only after the writes issued before it have completed
  assert property (issue_load && issue_fuse == FUSE_FIRST |-> lock_drain_state && lock_drained);

  // The Write of a pair goes to the hold, and only after its Compare has issued
  assert property (issue_load |-> issue_fuse != FUSE_SECOND);
  assert property (issue_hold |-> hold_await);
  assert property (!(issue_load && hold_issue));

  // A controller reset drops a waiting answer
  assert property (fail_valid && !fail_ready && !clear |=> fail_valid && $stable(
      fail_ctx
  ) && $stable(
      fail_status
  ) && $stable(
      fail_dw0
  ));

endmodule
