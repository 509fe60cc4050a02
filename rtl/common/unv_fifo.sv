// Flop FIFO with a registered full flag and a view of every entry.
module unv_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2,  // a power of two
    parameter bit HEAD_REG = 1'b0,  // head from a register, for a head that leaves the unit
    localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    input  logic              push,
    input  logic [ WIDTH-1:0] push_data,
    input  logic              pop,
    output logic [ WIDTH-1:0] head,
    output logic              empty,
    output logic              full,
    output logic [CountW-1:0] count,
    output logic [ WIDTH-1:0] entries    [DEPTH],
    output logic [ DEPTH-1:0] entry_valid
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PtrW-1:0] read_ptr;
  logic [PtrW-1:0] write_ptr;
  logic [CountW-1:0] count_next;

  // Pointers wrap naturally
  initial begin
    if ((DEPTH & (DEPTH - 1)) != 0) begin
      $fatal(1, "unv_fifo depth %0d is not a power of two", DEPTH);
    end
  end

  assign empty = (count == '0);
  assign count_next = count + CountW'(push) - CountW'(pop);

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      mem[write_ptr] <= push_data;
    end
  end

  // HEAD
  // The registered head is loaded from the entry behind the popped one, or from the push when
  // that entry is the one being written.
  if (HEAD_REG) begin : g_head_reg
    logic [WIDTH-1:0] head_q;
    logic [ PtrW-1:0] next_ptr;

    assign next_ptr = (DEPTH > 1) ? read_ptr + PtrW'(1) : '0;

    always_ff @(posedge clk) begin
      if (push && ((count == '0) || (pop && (count == CountW'(1))))) begin
        head_q <= push_data;
      end else if (pop) begin
        head_q <= mem[next_ptr];
      end
    end

    assign head = head_q;
  end else begin : g_head_mux
    assign head = mem[read_ptr];
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
      full <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + PtrW'(1);
      end
      if (pop) begin
        read_ptr <= read_ptr + PtrW'(1);
      end
      count <= count_next;
      full  <= (count_next == CountW'(DEPTH));
    end
  end

  // OCCUPANCY VIEW
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entries[i] = mem[i];
      entry_valid[i] = (PtrW'(i - int'(read_ptr)) < PtrW'(count)) || (count == CountW'(DEPTH));
    end
  end

endmodule
