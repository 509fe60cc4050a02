// Landing word queue for one buffer target, with every queued address in view.
module unv_buf_landq
  import unv_pkg::*;
#(
    parameter int unsigned DEPTH = 4,  // a power of two
    localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push,
    input  logic [BUF_WADDR_W-1:0] push_addr,
    input  logic [    HDATA_W-1:0] push_data,
    input  logic [    HSTRB_W-1:0] push_be,
    input  logic                   pop,
    output logic                   full,
    output logic                   empty,
    output logic [BUF_WADDR_W-1:0] head_addr,
    output logic                   head_partial,
    output logic [    HDATA_W-1:0] popped_data,          // the word popped in the cycle before
    output logic [    HSTRB_W-1:0] popped_be,
    output logic [BUF_WADDR_W-1:0] queued_addr [DEPTH],
    output logic [      DEPTH-1:0] queued_valid
);

  logic [HDATA_W-1:0] slot_data    [DEPTH];
  logic [HSTRB_W-1:0] slot_be      [DEPTH];
  logic [  DEPTH-1:0] slot_partial;
  logic [   PtrW-1:0] read_ptr;
  logic [   PtrW-1:0] write_ptr;
  logic [   PtrW-1:0] write_next;
  logic [   PtrW-1:0] read_next;
  logic [   PtrW-1:0] popped_ptr;

  initial begin
    if ((DEPTH & (DEPTH - 1)) != 0) begin
      $fatal(1, "unv_buf_landq depth %0d is not a power of two", DEPTH);
    end
  end

  // STORAGE
  // The free slot at write_ptr loads the port's word in every cycle the queue has room, so
  // its enable comes from flops only and push just moves the pointer. That keeps the
  // address decode of the landing port off the 300 enables.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (!full && (write_ptr == PtrW'(slot))) begin
        queued_addr[slot]  <= push_addr;
        slot_data[slot]    <= push_data;
        slot_be[slot]      <= push_be;
        slot_partial[slot] <= push_be != '1;
      end
    end
  end

  // POINTERS
  assign write_next = write_ptr + PtrW'(1);
  assign read_next  = read_ptr + PtrW'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr     <= '0;
      write_ptr    <= '0;
      queued_valid <= '0;
      full         <= 1'b0;
      empty        <= 1'b1;
    end else begin
      if (push) write_ptr <= write_next;
      if (pop) read_ptr <= read_next;
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (push && (write_ptr == PtrW'(slot))) queued_valid[slot] <= 1'b1;
        else if (pop && (read_ptr == PtrW'(slot))) queued_valid[slot] <= 1'b0;
      end
      if (push && !pop) begin
        full  <= (write_next == read_ptr);
        empty <= 1'b0;
      end else if (pop && !push) begin
        full  <= 1'b0;
        empty <= (read_next == write_ptr);
      end
    end
  end

  // HEAD
  // A popped slot is written again at the earliest at the end of the cycle after its pop
  always_ff @(posedge clk) begin
    popped_ptr <= read_ptr;
  end

  assign popped_data  = slot_data[popped_ptr];
  assign popped_be    = slot_be[popped_ptr];
  assign head_addr    = queued_addr[read_ptr];
  assign head_partial = slot_partial[read_ptr];

endmodule
