// Writes of one request queue counted into the RAM, in the order the queue popped them.
module unv_buf_done
  import unv_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  pop,      // a write left the queue for its bank
    input  logic                  partial,  // read, merge and write back
    output logic [BUF_DONE_W-1:0] done      // writes in the RAM this cycle
);

  // A full write reaches the RAM in the cycle after its pop and a partial one in the fourth.
  // A write is never counted before one popped ahead of it, so a full write behind a partial
  // one waits for it and both are counted together.
  localparam int unsigned FullDelay = 1;
  localparam int unsigned PartialDelay = 4;

  // DUE COUNTS
  // due[k] is counted k cycles from now, and due[0] is the output
  logic [BUF_DONE_W-1:0] due[PartialDelay];
  logic [PartialDelay-1:0] slot;  // where this cycle's write is counted, one-hot

  // The write's own delay, or later to stay behind the latest write still waiting
  always_comb begin
    slot = '0;
    if (pop) begin
      if (partial) begin
        slot[PartialDelay-1] = 1'b1;
      end else if (due[3] != '0) begin
        slot[2] = 1'b1;
      end else if (due[2] != '0) begin
        slot[1] = 1'b1;
      end else begin
        slot[FullDelay-1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < PartialDelay; k++) due[k] <= '0;
    end else begin
      for (int k = 0; k < PartialDelay - 1; k++) begin
        due[k] <= due[k+1] + BUF_DONE_W'(slot[k]);
      end
      due[PartialDelay-1] <= BUF_DONE_W'(slot[PartialDelay-1]);
    end
  end

  assign done = due[0];

endmodule
