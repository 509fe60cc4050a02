// Request queue of one buffer port or landing target, with every slot in view.
module unv_buf_reqq
  import unv_pkg::*;
#(
    parameter int unsigned DEPTH = 2,  // a power of two
    parameter int unsigned INFO_W = 8,
    parameter int unsigned DATA_W = HDATA_W,
    localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  logic [INFO_W-1:0] push_info,
    input  logic [DATA_W-1:0] push_data,
    input  logic              pop,
    output logic              full,
    output logic              empty,
    output logic              full_next,
    output logic [  PtrW-1:0] head_slot,
    output logic [  PtrW-1:0] tail_slot,
    output logic [INFO_W-1:0] head_info,
    output logic [INFO_W-1:0] head_after_pop,         // next head if this cycle pops
    output logic [INFO_W-1:0] head_held,              // next head if it does not
    output logic [DATA_W-1:0] popped_data,            // the slot popped in the cycle before
    output logic [INFO_W-1:0] slot_info     [DEPTH],
    output logic [ DEPTH-1:0] slot_valid
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic [DATA_W-1:0] slot_data  [DEPTH];
  logic [  PtrW-1:0] read_ptr;
  logic [  PtrW-1:0] write_ptr;
  logic [  PtrW-1:0] popped_ptr;
  logic [CountW-1:0] count;
  logic [CountW-1:0] count_next;

  initial begin
    if ((DEPTH & (DEPTH - 1)) != 0) begin
      $fatal(1, "unv_buf_reqq depth %0d is not a power of two", DEPTH);
    end
  end

  // STORAGE
  // The free slot at write_ptr loads the port's request in every cycle the queue has room, so
  // its enable comes from flops only and push just moves the pointer.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (!full && (write_ptr == PtrW'(slot))) begin
        slot_info[slot] <= push_info;
        slot_data[slot] <= push_data;
      end
    end
  end

  // POINTERS
  assign count_next = count + CountW'(push) - CountW'(pop);
  assign full_next  = (count_next == CountW'(DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr   <= '0;
      write_ptr  <= '0;
      count      <= '0;
      slot_valid <= '0;
      full       <= 1'b0;
      empty      <= 1'b1;
    end else begin
      if (push) write_ptr <= write_ptr + PtrW'(1);
      if (pop) read_ptr <= read_ptr + PtrW'(1);
      count <= count_next;
      full  <= full_next;
      empty <= (count_next == '0);
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (push && (write_ptr == PtrW'(slot))) slot_valid[slot] <= 1'b1;
        else if (pop && (read_ptr == PtrW'(slot))) slot_valid[slot] <= 1'b0;
      end
    end
  end

  // HEAD
  // The head request is held in a register of its own, so the arbiter reads it without the
  // read pointer's mux. After a pop the next slot moves in, or the port's request of this
  // cycle when the queue runs dry. The head of an empty queue is never used.
  logic [INFO_W-1:0] head_q;

  assign head_after_pop = (count > CountW'(1)) ? slot_info[read_ptr+PtrW'(1)] : push_info;
  assign head_held      = empty ? push_info : head_q;

  always_ff @(posedge clk) begin
    head_q <= pop ? head_after_pop : head_held;
  end

  // A popped slot is loaded again at the earliest at the end of the cycle after its pop
  always_ff @(posedge clk) begin
    popped_ptr <= read_ptr;
  end

  assign head_slot   = read_ptr;
  assign tail_slot   = write_ptr;
  assign head_info   = head_q;
  assign popped_data = slot_data[popped_ptr];

endmodule
