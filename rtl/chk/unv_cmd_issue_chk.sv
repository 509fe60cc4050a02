// Assertions on the issue stage and the completions without the FTL.
module unv_cmd_issue_chk
  import unv_pkg::*;
  import unv_cmd_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    issue_load,
    input unv_fuse_e               issue_fuse,
    input logic                    issue_counted,
    input logic                    head_blocked,
    input logic                    park_write,
    input logic                    park_first,
    input logic                    park_second,
    input logic                    head_take,
    input logic                    wait_take,
    input logic                    wait_free_one,
    input logic                    wait_free_two,
    input logic                    wait_issue,
    input logic                    fail_valid,
    input logic                    fail_ready,
    input logic        [CTX_W-1:0] fail_ctx,
    input unv_status_t             fail_status,
    input logic        [     31:0] fail_dw0
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A Write or Write Zeroes never passes a held entry or a parked command it overlaps
  assert property (issue_load && issue_counted |-> !head_blocked);

  // The halves of a pair leave the head only through the wait list
  assert property (issue_load |-> issue_fuse == FUSE_NONE);
  assert property (!(issue_load && wait_issue));

  // A Compare leaves room for its Write, which therefore always finds an entry
  assert property (park_first |-> wait_free_two);
  assert property (park_write |-> wait_free_one);
  assert property (issue_fuse == FUSE_SECOND && $past(
      park_first
  ) && !$past(
      clear
  ) |-> wait_free_one);
  assert property (head_take |-> park_first && !head_blocked && !wait_take);

  // At most one way out of the head in a cycle
  assert property ($onehot0({issue_load, park_write, park_first, park_second}));

  // A controller reset drops a waiting answer
  assert property (fail_valid && !fail_ready && !clear |=> fail_valid && $stable(
      fail_ctx
  ) && $stable(
      fail_status
  ) && $stable(
      fail_dw0
  ));

endmodule
