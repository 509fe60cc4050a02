// Assertions on the fused-pair lock table and the write epochs.
module unv_cmd_lock_chk
  import unv_cmd_pkg::*;
#(
    parameter int unsigned CountW  = 11,
    parameter int unsigned BUCKETS = 16
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                take,
    input logic                                entry_free,
    input logic [BUCKETS-1:0]                  take_mask,
    input logic [BUCKETS-1:0]                  ready,
    input logic [BUCKETS-1:0][1:0]             dec,
    input logic [BUCKETS-1:0][1:0][CountW-1:0] in_flight
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (take |-> entry_free);

  // A bucket flips only when the epoch it reuses is empty
  assert property (take |-> &(ready | ~take_mask));

  // An epoch counter never goes below zero
  for (genvar b = 0; b < BUCKETS; b++) begin : g_bucket
    assert property (dec[b][0] |-> in_flight[b][0] != '0);
    assert property (dec[b][1] |-> in_flight[b][1] != '0);
  end

endmodule
