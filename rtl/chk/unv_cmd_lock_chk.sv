// Assertions on the fused-pair lock table and the write epochs.
module unv_cmd_lock_chk
  import unv_cmd_pkg::*;
#(
    parameter int unsigned CountW = 11
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         take,
    input logic                         entry_free,
    input logic                         bind_valid,
    input logic                         cancel,
    input logic [     LOCK_ENTRIES-1:0] valid,
    input logic [$clog2(LOCK_ENTRIES)-1:0] last_index,
    input logic [1:0]                   dec,
    input logic [1:0][CountW-1:0]       in_flight
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (take |-> entry_free);
  assert property (!(take && (bind_valid || cancel)));
  assert property (bind_valid |-> valid[last_index]);
  assert property (cancel |-> valid[last_index]);

  // An epoch counter never goes below zero
  assert property (dec[0] |-> in_flight[0] != '0);
  assert property (dec[1] |-> in_flight[1] != '0);

endmodule
