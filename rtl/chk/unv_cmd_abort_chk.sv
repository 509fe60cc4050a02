// Assertions on the abort slots.
module unv_cmd_abort_chk
  import unv_pkg::*;
  import unv_cmd_pkg::*;
#(
    parameter int unsigned TargetW = 18
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                arm_valid,
    input logic                                arm_ready,
    input logic                                arming,
    input logic                                pop_valid,
    input logic                                cpl_valid,
    input logic                                cpl_ready,
    input logic [ABORT_SLOTS-1:0][        1:0] state,
    input logic [ABORT_SLOTS-1:0][TargetW-1:0] target,
    input logic [ABORT_SLOTS-1:0][TargetW-1:0] delivered
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Counting stays exact only if nothing leaves the intake while a slot arms
  assert property (arming |-> !pop_valid);
  assert property (arming |-> !(arm_valid && arm_ready));
  assert property (cpl_valid && !cpl_ready |=> cpl_valid);

  for (genvar k = 0; k < ABORT_SLOTS; k++) begin : g_slot
    assert property (state[k] == 2'd2 |-> delivered[k] <= target[k]);
  end

endmodule
