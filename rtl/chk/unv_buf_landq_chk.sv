// Occupancy and handshake checks for each landing queue of the buffer.
module unv_buf_landq_chk #(
    parameter int unsigned DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic             pop,
    input logic             full,
    input logic             empty,
    input logic [DEPTH-1:0] queued_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_no_overflow :
  assert property (!(push && full))
  else $error("landing queue pushed while full");

  a_no_underflow :
  assert property (!(pop && empty))
  else $error("landing queue popped while empty");

  a_controls_known :
  assert property (!$isunknown({push, pop}))
  else $error("landing queue push or pop is unknown");

  a_flags_match :
  assert property ((full == (&queued_valid)) && (empty == !(|queued_valid)))
  else $error("landing queue flags disagree with its slots");

  a_count_step :
  assert property ($past(
      rst_n
  ) |-> $countones(
      queued_valid
  ) == $countones(
      $past(queued_valid)
  ) + int'($past(
      push
  )) - int'($past(
      pop
  )))
  else $error("landing queue occupancy moved by more than its push and pop");

endmodule

bind unv_buf_landq unv_buf_landq_chk #(
    .DEPTH(DEPTH)
) landq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .push        (push),
    .pop         (pop),
    .full        (full),
    .empty       (empty),
    .queued_valid(queued_valid)
);
