// Assertions on the walk start that segment requests ask for.
module unv_cmd_xreq_chk
  import unv_pkg::*;
#(
    parameter int unsigned NUM_CTX = 1024
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             alloc_valid,
    input logic [CTX_W-1:0] alloc_ctx,
    input logic             xreq_valid,
    input logic             xreq_ready,
    input logic [CTX_W-1:0] xreq_ctx,
    input logic             xreq_first
);

  localparam int unsigned CtxIdxW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // Contexts with a request of their present command
  logic [NUM_CTX-1:0] requested;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      requested <= '0;
    end else begin
      if (alloc_valid) begin
        requested[CtxIdxW'(alloc_ctx)] <= 1'b0;
      end
      if (xreq_valid && xreq_ready) begin
        requested[CtxIdxW'(xreq_ctx)] <= 1'b1;
      end
    end
  end

  // A walk goes on only from a request of the same command, or it would start from a walker
  // position left by an earlier command on the context
  a_first_of_command :
  assert property (xreq_valid && xreq_ready && !xreq_first |-> requested[CtxIdxW'(xreq_ctx)])
  else $error("context %0d: the first request of its command does not start a new walk", xreq_ctx);

endmodule
