// Order and queue-room checks of the completion unit's CQE write stage.
module unv_cpl_write_chk
  import unv_pkg::*;
#(
    parameter int unsigned IRQ_DEPTH = 4,
    parameter int unsigned IrqCountW = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    input logic                 slot_valid,
    input logic                 slot_room,
    input logic                 out_direct,
    input logic                 out_empty,
    input logic                 base_pop,
    input logic                 base_empty,
    input logic                 cqe_load,
    input logic [          7:0] cqe_slot,    // low bits of the loaded CQE's slot
    input logic                 cqe_valid,
    input logic                 cqe_ready,
    input logic [  HADDR_W-1:0] cqe_addr,
    input logic [IrqCountW-1:0] irq_count
);

  logic active;

  assign active = rst_n && !clear;

  // SLOT DECISIONS
  a_slot_room :
  assert property (@(posedge clk) disable iff (!active) slot_valid |-> slot_room)
  else $error("slot decision taken with the outcome FIFO full");

  // A decision skips the FIFO only when nothing waits there, to keep slot order.
  a_direct_in_order :
  assert property (@(posedge clk) disable iff (!active) out_direct |-> out_empty)
  else $error("slot decision passed older ones in the outcome FIFO");

  a_base_owed :
  assert property (@(posedge clk) disable iff (!active) base_pop |-> !base_empty)
  else $error("base taken for a slot decision before its response came");

  // CQE AND INTERRUPT
  a_cqe_slot :
  assert property (@(posedge clk) disable iff (!active)
      cqe_load |=> (cqe_addr[3:0] == 4'h0) && (cqe_addr[11:4] == $past(
      cqe_slot
  )))
  else $error("CQE at %h does not match its slot", cqe_addr);

  a_irq_room :
  assert property (@(posedge clk) disable iff (!active)
      cqe_valid && cqe_ready |-> int'(irq_count) < IRQ_DEPTH)
  else $error("CQE accepted with the interrupt event FIFO full");

endmodule
