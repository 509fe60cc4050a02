// Promises between the fetch, command and completion units that the one-CQE proofs rest on.
module unv_handoff_chk
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129,
    parameter int unsigned NUM_CTX = 1024
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        clear_next,  // the sequencer's announcement
    input logic [   NQ-1:0]            sq_valid,
    input logic [   NQ-1:0][QSZ_W-1:0] sq_size,
    input logic [   NQ-1:0][QSZ_W-1:0] sq_fhead,
    input logic [   NQ-1:0][QSZ_W-1:0] sq_head,
    input logic                        sqe_valid,
    input logic                        sqe_ready,
    input logic [QID_W-1:0]            sqe_sqid,
    input logic                        ctx_free,
    input logic                        req_valid,
    input logic                        req_ready,
    input logic [CTX_W-1:0]            req_ctx,
    input logic [QID_W-1:0]            req_sqid,
    input logic                        done_valid,
    input logic [CTX_W-1:0]            done_ctx
);

  localparam int unsigned CtxW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;

  // The units clear a cycle after the announcement
  logic clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear <= 1'b1;
    end else begin
      clear <= clear_next;
    end
  end

  logic active;
  assign active = rst_n && !clear;

  logic sqe_fire;
  logic req_fire;

  assign sqe_fire = sqe_valid && sqe_ready;
  assign req_fire = req_valid && req_ready;

  // CONTEXTS IN USE
  // Delivered commands not yet counted back to fetch, and contexts whose request has left
  // without its CQE reported back. A clear drops them all.
  int unsigned held;
  logic [NUM_CTX-1:0] pending;
  logic [CtxW-1:0] req_index;
  logic [CtxW-1:0] done_index;

  assign req_index  = req_ctx[CtxW-1:0];
  assign done_index = done_ctx[CtxW-1:0];

  always_ff @(posedge clk) begin
    if (!active) begin
      held <= 0;
      pending <= '0;
    end else begin
      held <= held + int'(sqe_fire) - int'(ctx_free);
      if (done_valid && int'(done_ctx) < NUM_CTX) begin
        pending[done_index] <= 1'b0;
      end
      if (req_fire && int'(req_ctx) < NUM_CTX) begin
        pending[req_index] <= 1'b1;
      end
    end
  end

  a_ctx_free_after_delivery :
  assert property (@(posedge clk) disable iff (!active) ctx_free |-> held != 0)
  else $error("context counted back to fetch without a delivered command");

  a_request_context_free :
  assert property (@(posedge clk) disable iff (!active)
      req_fire |-> int'(req_ctx) < NUM_CTX && int'(req_sqid) < NQ && !pending[req_index])
  else $error("completion request on context %0d, whose last CQE is not reported", req_ctx);

  a_done_for_request :
  assert property (@(posedge clk) disable iff (!active)
      done_valid |-> int'(done_ctx) < NUM_CTX && pending[done_index])
  else $error("context %0d reported back without a request", done_ctx);

  // SQ HEADS
  // The delivered head of an SQ moves one slot in the cycle after each delivery and at no
  // other time, and the fetch head stays inside the SQ. A created SQ starts both afresh in
  // the cycle after its valid bit rises, so the check waits two cycles.
  logic [NQ-1:0][QSZ_W-1:0] head_q;
  logic [NQ-1:0] valid_q;
  logic [NQ-1:0] valid_qq;
  logic fire_q;
  logic [QID_W-1:0] sqid_q;
  logic active_q;
  logic [NQ-1:0] heads_ok;
  int unsigned bad_sq;

  always_ff @(posedge clk) begin
    head_q   <= sq_head;
    valid_q  <= sq_valid;
    valid_qq <= valid_q;
    fire_q   <= sqe_fire;
    sqid_q   <= sqe_sqid;
    active_q <= active;
  end

  always_comb begin
    for (int s = 0; s < NQ; s++) begin
      logic [QSZ_W-1:0] next;
      logic settled;
      next = (head_q[s] == sq_size[s]) ? '0 : head_q[s] + 1'b1;
      settled = sq_valid[s] && valid_q[s] && valid_qq[s];
      heads_ok[s] = 1'b1;
      if (settled && fire_q && int'(sqid_q) == s) begin
        heads_ok[s] = (sq_head[s] == next);
      end else if (settled) begin
        heads_ok[s] = (sq_head[s] == head_q[s]);
      end
      if (settled && sq_fhead[s] > sq_size[s]) begin
        heads_ok[s] = 1'b0;
      end
    end
    bad_sq = 0;
    for (int s = NQ - 1; s >= 0; s--) begin
      if (!heads_ok[s]) begin
        bad_sq = s;
      end
    end
  end

  a_heads_follow_delivery :
  assert property (@(posedge clk) disable iff (!active) active_q |-> &heads_ok)
  else
    $error(
        "SQ %0d: head %0d moved without a delivery, or fetch head %0d outside the SQ",
        bad_sq,
        sq_head[bad_sq],
        sq_fhead[bad_sq]
    );

endmodule
