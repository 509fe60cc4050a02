// Assertions on the pairing entries of fused first halves.
module unv_cmd_pair_chk
  import unv_pkg::*;
  import unv_cmd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic [PAIR_ENTRIES-1:0]            valid,
    input logic [PAIR_ENTRIES-1:0][QID_W-1:0] sqid,
    input logic                               park,
    input logic                               full
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One waiting first half per SQ at most
  for (genvar e = 0; e < PAIR_ENTRIES; e++) begin : g_entry
    for (genvar f = e + 1; f < PAIR_ENTRIES; f++) begin : g_other
      assert property (!(valid[e] && valid[f] && sqid[e] == sqid[f]));
    end
  end

  assert property (park |-> !full);

endmodule
