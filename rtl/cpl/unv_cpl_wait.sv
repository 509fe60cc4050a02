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
    input logic [ NQ-1:0]           waiters,
    input logic [ NQ-1:0]           inflight,     // a popped entry has not taken its slot yet
    input logic [ NQ-1:0]           full,
    input logic [ NQ-1:0][CtxW-1:0] list_head,
    input logic                     head_load,    // a list head is written this cycle
    input logic [CqW-1:0]           head_load_cq,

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

  // RESUME PICK
  // The lowest CQ with waiters, no popped entry on its way and room is found over two cycles:
  // first the lowest in each group of PickGroup CQs with the head of its list, then the lowest
  // group. The registered pick is checked against the flags again before the pop, and its list
  // head is not used when it was written since it was read.
  // The full flags are those of the previous cycle, so a popped entry can still find its CQ
  // full, and then it goes back to the front of the list.
  localparam int unsigned PickGroup = 16;
  localparam int unsigned Groups = (NQ + PickGroup - 1) / PickGroup;
  localparam int unsigned SlotW = $clog2(PickGroup);

  logic [    NQ-1:0]            eligible;
  logic [Groups-1:0]            group_any;
  logic [Groups-1:0][SlotW-1:0] group_slot;
  logic [    NQ-1:0]            group_first;  // lowest eligible CQ of each group
  logic [Groups-1:0][ CtxW-1:0] group_head;
  logic [Groups-1:0]            group_any_q;
  logic [Groups-1:0][SlotW-1:0] group_slot_q;
  logic [    NQ-1:0]            group_first_q;
  logic [Groups-1:0][ CtxW-1:0] group_head_q;
  logic [    NQ-1:0]            pick_hot;
  logic [   CqW-1:0]            pick_cq_next;
  logic [  CtxW-1:0]            pick_head_next;
  logic [   CqW-1:0]            pick_cq_q;
  logic [    NQ-1:0]            pick_hot_q;  // the registered pick, one-hot
  logic [  CtxW-1:0]            pick_head;
  logic                         pick_valid;
  logic [       1:0]            load_hist;  // list heads written one and two cycles ago
  logic [       1:0][  CqW-1:0] load_cq_hist;
  logic                         head_stale;
  logic [  CtxW-1:0]            next_rdata;
  logic [  RecW-1:0]            rec_rdata;

  assign eligible = waiters & ~inflight & ~full;

  // Lowest in each group
  always_comb begin
    group_any   = '0;
    group_slot  = '0;
    group_first = '0;
    group_head  = '0;
    for (int g = 0; g < Groups; g++) begin
      for (int k = PickGroup - 1; k >= 0; k--) begin
        if ((g * PickGroup + k < NQ) && eligible[g*PickGroup+k]) begin
          group_any[g]  = 1'b1;
          group_slot[g] = SlotW'(k);
        end
      end
      for (int k = 0; k < PickGroup; k++) begin
        if (g * PickGroup + k < NQ) begin
          group_first[g*PickGroup+k] = eligible[g*PickGroup+k] && (group_slot[g] == SlotW'(k));
          group_head[g] = group_head[g]
              | (list_head[g*PickGroup+k] & {CtxW{group_first[g*PickGroup+k]}});
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      group_any_q   <= '0;
      group_slot_q  <= '0;
      group_first_q <= '0;
      group_head_q  <= '0;
    end else begin
      group_any_q   <= group_any;
      group_slot_q  <= group_slot;
      group_first_q <= group_first;
      group_head_q  <= group_head;
    end
  end

  // Lowest group
  always_comb begin
    logic found;
    found = 1'b0;
    pick_hot = '0;
    pick_cq_next = '0;
    pick_head_next = '0;
    for (int g = 0; g < Groups; g++) begin
      if (group_any_q[g] && !found) begin
        found = 1'b1;
        pick_cq_next = CqW'(g * PickGroup + int'(group_slot_q[g]));
        pick_head_next = group_head_q[g];
        for (int k = 0; k < PickGroup; k++) begin
          if (g * PickGroup + k < NQ) begin
            pick_hot[g*PickGroup+k] = group_first_q[g*PickGroup+k];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pick_cq_q    <= '0;
      pick_hot_q   <= '0;
      pick_head    <= '0;
      load_hist    <= '0;
      load_cq_hist <= '0;
    end else begin
      pick_cq_q    <= pick_cq_next;
      pick_hot_q   <= pick_hot;
      pick_head    <= pick_head_next;
      load_hist    <= {load_hist[0], head_load};
      load_cq_hist <= {load_cq_hist[0], head_load_cq};
    end
  end

  // Check of the pick. The head of a CQ being popped also changes, but that CQ is not eligible.
  assign head_stale = (load_hist[0] && (load_cq_hist[0] == pick_cq_q))
      || (load_hist[1] && (load_cq_hist[1] == pick_cq_q));

  always_comb begin
    pick_valid = 1'b0;
    for (int c = 0; c < NQ; c++) begin
      pick_valid = pick_valid | (pick_hot_q[c] && eligible[c]);
    end
    pick_valid = pick_valid && !head_stale;
  end

  assign pick_cq   = pick_cq_q;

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
