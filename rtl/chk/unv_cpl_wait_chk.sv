// Pick checks of the completion unit's wait lists.
module unv_cpl_wait_chk #(
    parameter int unsigned NQ   = 129,
    parameter int unsigned CqW  = 8,
    parameter int unsigned CtxW = 10
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      clear,
    input logic [  NQ-1:0]           waiters,
    input logic [  NQ-1:0]           inflight,
    input logic [  NQ-1:0]           full,
    input logic [  NQ-1:0][CtxW-1:0] list_head,
    input logic [  NQ-1:0]           pick_hot,   // registered pick, one-hot
    input logic [ CqW-1:0]           pick_cq,
    input logic [CtxW-1:0]           pick_head,
    input logic                      pop_start
);

  logic active;

  assign active = rst_n && !clear;

  // REGISTERED PICK
  a_pick_one_hot :
  assert property (@(posedge clk) disable iff (!active)
      (pick_hot == '0) || ((int'(pick_cq) < NQ) && (pick_hot == (NQ)'(1) << pick_cq)))
  else $error("pick of CQ %0d disagrees with its one-hot form", pick_cq);

  // POP
  // A pop starts on a CQ that may be resumed, from the head its list has now.
  a_pop_eligible :
  assert property (@(posedge clk) disable iff (!active)
      pop_start |-> waiters[pick_cq] && !inflight[pick_cq] && !full[pick_cq])
  else $error("pop of CQ %0d, which has no waiters, a pop on its way or no room", pick_cq);

  a_pop_head :
  assert property (@(posedge clk) disable iff (!active)
      pop_start |-> pick_head == list_head[pick_cq])
  else
    $error(
        "pop of CQ %0d from context %0d, its list head is %0d",
        pick_cq,
        pick_head,
        list_head[pick_cq]
    );

endmodule
