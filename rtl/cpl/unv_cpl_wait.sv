// CQ wait lists: the pick of a CQ to resume, and the link and record RAMs through the context index.
module unv_cpl_wait
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129,
    parameter int unsigned NUM_CTX = 1024,
    localparam int unsigned CqW = (NQ > 1) ? $clog2(NQ) : 1,
    localparam int unsigned CtxW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // List state kept by the slot stage
    input logic [NQ-1:0]           waiters,
    input logic [NQ-1:0]           inflight,  // a popped entry has not taken its slot yet
    input logic [NQ-1:0]           full,
    input logic [NQ-1:0][CtxW-1:0] list_head,

    // Links and records written by the slot stage
    input logic                   link_write,
    input logic        [CtxW-1:0] link_waddr,
    input logic        [CtxW-1:0] link_wdata,
    input logic                   park_write,
    input logic        [CtxW-1:0] park_ctx,
    input unv_cplreq_t            park_req,

    // Pop of one list head
    output logic            pop_start,
    output logic [ CqW-1:0] pick_cq,
    output logic            pop_valid,  // pointer and record being read
    output logic [ CqW-1:0] pop_cq,
    output logic [CtxW-1:0] pop_ctx,
    output logic [CtxW-1:0] pop_next,

    // Popped entry waiting for stage 1
    output logic                  resume_valid,
    input  logic                  resume_take,
    output unv_cplreq_t           resume_req,
    output logic        [CqW-1:0] resume_cq
);

  localparam int unsigned RecW = $bits(unv_cplreq_t);

  // The head of the picked list, read as an AND-OR tree that gives zero past the last CQ
  logic [CtxW-1:0] pick_head;

  always_comb begin
    pick_head = '0;
    for (int c = 0; c < NQ; c++) begin
      pick_head = pick_head | (list_head[c] & {CtxW{int'(pick_cq) == c}});
    end
  end

  // RESUME PICK
  // The pick uses the full flags of the previous cycle, so a popped entry can still find its
  // CQ full, and then it goes back to the front of the list.
  logic pick_valid;
  logic [CtxW-1:0] next_rdata;
  logic [RecW-1:0] rec_rdata;

  always_comb begin
    pick_valid = 1'b0;
    pick_cq = '0;
    for (int c = NQ - 1; c >= 0; c--) begin
      if (waiters[c] && !inflight[c] && !full[c]) begin
        pick_valid = 1'b1;
        pick_cq = CqW'(c);
      end
    end
  end

  assign pop_start = pick_valid && !pop_valid && !resume_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pop_valid <= 1'b0;
      pop_cq    <= '0;
      pop_ctx   <= '0;
    end else begin
      pop_valid <= pop_start;
      pop_cq    <= pick_cq;
      pop_ctx   <= pick_head;
    end
  end

  // WAIT LIST RAMS
  // A link written in the cycle the popped entry's pointer is read would be missed by the
  // read, so it is forwarded.
  logic            link_fwd_valid;
  logic [CtxW-1:0] link_fwd_addr;
  logic [CtxW-1:0] link_fwd_data;

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(CtxW)
  ) u_next (
      .clk  (clk),
      .re   (pop_start),
      .raddr(pick_head),
      .rdata(next_rdata),
      .we   (link_write),
      .waddr(link_waddr),
      .wdata(link_wdata)
  );

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(RecW)
  ) u_record (
      .clk  (clk),
      .re   (pop_start),
      .raddr(pick_head),
      .rdata(rec_rdata),
      .we   (park_write),
      .waddr(park_ctx),
      .wdata(park_req)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      link_fwd_valid <= 1'b0;
    end else begin
      link_fwd_valid <= link_write && pop_start;
    end
  end

  always_ff @(posedge clk) begin
    link_fwd_addr <= link_waddr;
    link_fwd_data <= link_wdata;
  end

  assign pop_next = (link_fwd_valid && (link_fwd_addr == pop_ctx)) ? link_fwd_data : next_rdata;

  // RESUMED ENTRY
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      resume_valid <= 1'b0;
    end else if (pop_valid) begin
      resume_valid <= 1'b1;
    end else if (resume_take) begin
      resume_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid) begin
      resume_req <= unv_cplreq_t'(rec_rdata);
      resume_cq  <= pop_cq;
    end
  end

endmodule
