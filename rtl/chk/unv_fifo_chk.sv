// Overflow, underflow and occupancy checks for every FIFO instance.
module unv_fifo_chk #(
    parameter int unsigned DEPTH  = 2,
    parameter int unsigned CountW = 2,
    parameter int unsigned WIDTH  = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              push,
    input logic              pop,
    input logic              empty,
    input logic              full,
    input logic [CountW-1:0] count,
    input logic [ WIDTH-1:0] head,
    input logic [ WIDTH-1:0] head_entry  // the entry at the read pointer
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // HANDSHAKE
  a_no_overflow :
  assert property (push && full |-> pop)
  else $error("FIFO pushed while full");

  a_no_underflow :
  assert property (!pop || !empty)
  else $error("FIFO popped while empty");

  a_controls_known :
  assert property (!$isunknown({push, pop}))
  else $error("FIFO push or pop is unknown");

  // OCCUPANCY
  a_count_range :
  assert property (int'(count) <= int'(DEPTH))
  else $error("FIFO count %0d past its depth", count);

  a_flags_match :
  assert property ((empty == (count == '0)) && (full == (int'(count) == int'(DEPTH))))
  else $error("FIFO flags disagree with its count");

  a_count_step :
  assert property ($past(
      rst_n && !flush
  ) |-> int'(count) == int'($past(
      count
  )) + int'($past(
      push
  )) - int'($past(
      pop
  )))
  else $error("FIFO count moved by more than its push and pop");

  // HEAD
  a_head_is_entry :
  assert property (!empty |-> head === head_entry)
  else $error("FIFO head differs from the entry at its read pointer");

endmodule

bind unv_fifo unv_fifo_chk #(
    .DEPTH (DEPTH),
    .CountW(CountW),
    .WIDTH (WIDTH)
) fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .push(push),
    .pop(pop),
    .empty(empty),
    .full(full),
    .count(count),
    .head(head),
    .head_entry(mem[read_ptr])
);
