// Occupancy and handshake checks for each request queue of the buffer.
module unv_buf_reqq_chk #(
    parameter  int unsigned DEPTH  = 2,
    parameter  int unsigned INFO_W = 8,
    localparam int unsigned PtrW   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic              pop,
    input logic              full,
    input logic              empty,
    input logic [ DEPTH-1:0] slot_valid,
    input logic [  PtrW-1:0] head_slot,
    input logic [INFO_W-1:0] head_info,
    input logic [INFO_W-1:0] slot_info [DEPTH]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Ready comes from a flop, so a push never counts on a pop in the same cycle
  a_no_overflow :
  assert property (!(push && full))
  else $error("request queue pushed while full");

  a_no_underflow :
  assert property (!(pop && empty))
  else $error("request queue popped while empty");

  a_controls_known :
  assert property (!$isunknown({push, pop}))
  else $error("request queue push or pop is unknown");

  a_flags_match :
  assert property ((full == (&slot_valid)) && (empty == !(|slot_valid)))
  else $error("request queue flags disagree with its slots");

  a_count_step :
  assert property ($past(
      rst_n
  ) |-> $countones(
      slot_valid
  ) == $countones(
      $past(slot_valid)
  ) + int'($past(
      push
  )) - int'($past(
      pop
  )))
  else $error("request queue occupancy moved by more than its push and pop");

  // The head register is a copy of the slot at the read pointer
  a_head_copy :
  assert property (!empty |-> (head_info == slot_info[head_slot]))
  else $error("request queue head register differs from its head slot");

endmodule

bind unv_buf_reqq unv_buf_reqq_chk #(
    .DEPTH (DEPTH),
    .INFO_W(INFO_W)
) reqq_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .pop       (pop),
    .full      (full),
    .empty     (empty),
    .slot_valid(slot_valid),
    .head_slot (head_slot),
    .head_info (head_info),
    .slot_info (slot_info)
);
