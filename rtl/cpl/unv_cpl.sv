// CQE assembly, CQ slot allocation and per-CQ wait lists.
module unv_cpl
  import unv_pkg::*;
#(
    parameter int unsigned NQ = 129,
    parameter int unsigned NUM_CTX = 1024
) (
    input logic               clk,
    input logic               rst_n,
          unv_ctrl_if.unit    ctrl,
          unv_qstate_if.cpl   qstate,
          unv_qbase_if.client cq_base,
          unv_cplreq_if.cpl   cplreq,
          unv_hwr_if.client   cqe_wr,
          unv_irqev_if.cpl    irqev
);

  localparam int unsigned CtxW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned CqW = (NQ > 1) ? $clog2(NQ) : 1;
  localparam int unsigned InDepth = 4;
  localparam int unsigned BaseDepth = 4;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned IrqDepth = 4;
  localparam int unsigned RecW = $bits(unv_cplreq_t);
  localparam logic [4:0] CqeBytes = 5'd16;

  typedef logic [QSZ_W-1:0] ptr_t;

  // Completion on its way to a slot
  typedef struct packed {
    unv_cplreq_t    req;
    logic [CqW-1:0] cq;
    logic           resumed;  // popped from the CQ wait list
  } entry_t;

  // Slot decision, in the order the base addresses were requested
  typedef struct packed {
    logic           take;   // else parked, only its base response is dropped
    unv_cplreq_t    req;
    logic [CqW-1:0] cq;
    ptr_t           tail;
    logic           phase;
  } outcome_t;

  typedef struct packed {
    logic [HADDR_W-1:12] page;
    logic [HADDR_W-1:20] upper_inc;  // page bits above the tail's reach, plus one
  } base_t;

  typedef struct packed {
    logic [QID_W-1:0] cqid;
    logic [VEC_W-1:0] vector;
    logic             ien;
  } irq_t;

  logic soft_reset;
  assign soft_reset = ctrl.clear;

  function automatic logic [CqW-1:0] cq_index(input logic [QID_W-1:0] qid);
    return (int'(qid) < NQ) ? CqW'(qid) : '0;
  endfunction

  function automatic ptr_t ring_next(input ptr_t value, input ptr_t size);
    return (value == size) ? '0 : value + ptr_t'(1);
  endfunction

  // CQ STATE
  ptr_t [NQ-1:0] tail;
  logic [NQ-1:0] phase;
  logic [NQ-1:0] waiters;  // the CQ wait list is not empty
  logic [NQ-1:0] inflight;  // an entry popped from the list has not taken its slot yet
  logic [NQ-1:0][CtxW-1:0] list_head;
  logic [NQ-1:0][CtxW-1:0] list_tail;
  logic [NQ-1:0] cq_valid_q;

  // INPUT FIFO
  entry_t [InDepth-1:0] in_fifo;
  logic [$clog2(InDepth+1)-1:0] in_count;
  logic [$clog2(InDepth)-1:0] in_rd;
  logic [$clog2(InDepth)-1:0] in_wr;
  logic in_push;
  logic in_pop;
  entry_t in_entry;

  assign in_push = cplreq.valid && cplreq.ready;

  always_comb begin
    in_entry.req = cplreq.req;
    in_entry.cq = (int'(cplreq.req.sqid) < NQ) ? cq_index(qstate.sq_cqid[cplreq.req.sqid]) : '0;
    in_entry.resumed = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (in_push) begin
      in_fifo[in_wr] <= in_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      in_count     <= '0;
      in_rd        <= '0;
      in_wr        <= '0;
      cplreq.ready <= 1'b0;
    end else begin
      logic [$clog2(InDepth+1)-1:0] count_next;
      count_next = in_count + $bits(in_count)'(in_push) - $bits(in_count)'(in_pop);
      in_count <= count_next;
      if (in_push) begin
        in_wr <= in_wr + 1'b1;
      end
      if (in_pop) begin
        in_rd <= in_rd + 1'b1;
      end
      cplreq.ready <= (int'(count_next) < InDepth);
    end
  end

  // RESUME PICK
  // One CQ is popped at a time. The pick uses the full flags of the previous cycle, so a
  // popped entry can still find its CQ full, and then it goes back to the front of the list.
  logic   [  NQ-1:0] full_q;
  logic              pick_valid;
  logic   [ CqW-1:0] pick_cq;
  logic              pop_valid;  // pointer and record being read
  logic   [ CqW-1:0] pop_cq;
  logic   [CtxW-1:0] pop_ctx;
  logic              resume_valid;
  entry_t            resume_entry;
  logic   [CtxW-1:0] next_rdata;
  logic   [CtxW-1:0] pop_next;
  logic   [RecW-1:0] rec_rdata;

  logic              s1_valid;
  entry_t            s1;
  logic              s2_valid;
  entry_t            s2;
  ptr_t              s2_tail;
  ptr_t              s2_tail_next;
  logic              s2_phase;
  logic              s2_take;
  logic              s2_park;
  logic              s2_repark;
  logic              s2_advance;

  always_comb begin
    pick_valid = 1'b0;
    pick_cq = '0;
    for (int c = NQ - 1; c >= 0; c--) begin
      if (waiters[c] && !inflight[c] && !full_q[c]) begin
        pick_valid = 1'b1;
        pick_cq = CqW'(c);
      end
    end
  end

  logic pop_start;
  assign pop_start = pick_valid && !pop_valid && !resume_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      pop_valid <= 1'b0;
      pop_cq    <= '0;
      pop_ctx   <= '0;
    end else begin
      pop_valid <= pop_start;
      pop_cq    <= pick_cq;
      pop_ctx   <= list_head[pick_cq];
    end
  end

  // WAIT LIST RAMS
  // A link written in the cycle the popped entry's pointer is read would be missed by the
  // read, so it is forwarded.
  logic [CtxW-1:0] link_waddr;
  logic [CtxW-1:0] link_wdata;
  logic [CtxW-1:0] park_ctx;
  logic            link_write;
  logic            link_fwd_valid;
  logic [CtxW-1:0] link_fwd_addr;
  logic [CtxW-1:0] link_fwd_data;

  assign park_ctx   = s2.req.ctx[CtxW-1:0];
  assign link_write = s2_advance && ((s2_park && waiters[s2.cq]) || (s2_repark && waiters[s2.cq]));
  assign link_waddr = s2_repark ? park_ctx : list_tail[s2.cq];
  assign link_wdata = s2_repark ? list_head[s2.cq] : park_ctx;

  unv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(CtxW)
  ) u_next (
      .clk  (clk),
      .re   (pop_start),
      .raddr(list_head[pick_cq]),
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
      .raddr(list_head[pick_cq]),
      .rdata(rec_rdata),
      .we   (s2_park && s2_advance),
      .waddr(park_ctx),
      .wdata(s2.req)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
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
  logic s1_load;
  logic s1_from_resume;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      resume_valid <= 1'b0;
    end else if (pop_valid) begin
      resume_valid <= 1'b1;
    end else if (s1_load && s1_from_resume) begin
      resume_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid) begin
      resume_entry.req     <= unv_cplreq_t'(rec_rdata);
      resume_entry.cq      <= pop_cq;
      resume_entry.resumed <= 1'b1;
    end
  end

  // STAGE 1: CQ STATE READ
  // The base address is requested here for every entry, taken or parked, and the answers
  // are matched in order with the slot decisions.
  logic                           s1_base_sent;
  logic                           s1_advance;
  logic [$clog2(BaseDepth+1)-1:0] base_owed;  // requested and not yet consumed
  logic                           base_pop;
  logic                           base_req_fire;

  assign s1_from_resume = resume_valid;
  assign s1_advance = s1_valid && (s1_base_sent || base_req_fire) && (!s2_valid || s2_advance);
  assign s1_load = (!s1_valid || s1_advance) && (resume_valid || (in_count != '0));
  assign in_pop = s1_load && !s1_from_resume;

  assign base_req_fire = cq_base.req_valid && cq_base.req_ready;
  assign cq_base.req_qid = QID_W'(s1.cq);

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      s1_valid <= 1'b0;
      s1_base_sent <= 1'b0;
      cq_base.req_valid <= 1'b0;
    end else begin
      logic owed_room;
      logic sent_next;
      owed_room = (int'(base_owed) + (base_req_fire ? 1 : 0)) < BaseDepth;
      sent_next = s1_base_sent || base_req_fire;
      if (s1_load) begin
        s1_valid <= 1'b1;
        s1_base_sent <= 1'b0;
        cq_base.req_valid <= owed_room;
      end else if (s1_advance) begin
        s1_valid <= 1'b0;
        s1_base_sent <= 1'b0;
        cq_base.req_valid <= 1'b0;
      end else begin
        s1_base_sent <= sent_next;
        cq_base.req_valid <= s1_valid && !sent_next && owed_room;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_load) begin
      s1 <= s1_from_resume ? resume_entry : in_fifo[in_rd];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      base_owed <= '0;
    end else begin
      base_owed <= base_owed + $bits(base_owed)'(base_req_fire) - $bits(base_owed)'(base_pop);
    end
  end

  // STAGE 2: SLOT
  // Tail and phase advance here, and a completion that meets a full CQ, a CQ with waiters or
  // a CQ whose popped entry is still on its way joins the back of that CQ's list.
  ptr_t s1_tail;
  logic s1_phase;
  ptr_t s2_head;
  logic s2_full;
  logic park_blocked;
  logic out_room;

  always_comb begin
    s1_tail  = tail[s1.cq];
    s1_phase = phase[s1.cq];
    if (s2_valid && s2_take && s2_advance && (s2.cq == s1.cq)) begin
      s1_tail  = s2_tail_next;
      s1_phase = (s2_tail_next == '0) ? !s2_phase : s2_phase;
    end
  end

  assign s2_head = qstate.cq_head[s2.cq];
  assign s2_full = (s2_tail_next == s2_head);
  assign s2_take = s2.resumed ? !s2_full : (!s2_full && !waiters[s2.cq] && !inflight[s2.cq]);
  assign s2_park = !s2.resumed && !s2_take;
  assign s2_repark = s2.resumed && !s2_take;
  assign park_blocked = s2_park && pop_valid && (pop_cq == s2.cq);
  assign s2_advance = s2_valid && out_room && !park_blocked;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      s2_valid <= 1'b0;
    end else if (s1_advance) begin
      s2_valid <= 1'b1;
    end else if (s2_advance) begin
      s2_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_advance) begin
      s2 <= s1;
      s2_tail <= s1_tail;
      s2_tail_next <= ring_next(s1_tail, qstate.cq_size[s1.cq]);
      s2_phase <= s1_phase;
    end
  end

  // CQ POINTERS AND WAIT LISTS
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      tail       <= '0;
      phase      <= '1;
      waiters    <= '0;
      inflight   <= '0;
      list_head  <= '0;
      list_tail  <= '0;
      cq_valid_q <= '0;
    end else begin
      cq_valid_q <= qstate.cq_valid;

      if (s2_advance && s2_take) begin
        tail[s2.cq] <= s2_tail_next;
        if (s2_tail_next == '0) begin
          phase[s2.cq] <= !s2_phase;
        end
        if (s2.resumed) begin
          inflight[s2.cq] <= 1'b0;
        end
      end

      if (s2_advance && s2_park) begin
        list_tail[s2.cq] <= park_ctx;
        waiters[s2.cq]   <= 1'b1;
        if (!waiters[s2.cq]) begin
          list_head[s2.cq] <= park_ctx;
        end
      end

      if (s2_advance && s2_repark) begin
        list_head[s2.cq] <= park_ctx;
        waiters[s2.cq]   <= 1'b1;
        inflight[s2.cq]  <= 1'b0;
        if (!waiters[s2.cq]) begin
          list_tail[s2.cq] <= park_ctx;
        end
      end

      if (pop_start) begin
        inflight[pick_cq] <= 1'b1;
      end

      if (pop_valid) begin
        if (pop_ctx == list_tail[pop_cq]) begin
          waiters[pop_cq] <= 1'b0;
        end else begin
          list_head[pop_cq] <= pop_next;
        end
      end

      // A created CQ starts empty with phase 1
      for (int c = 0; c < NQ; c++) begin
        if (qstate.cq_valid[c] && !cq_valid_q[c]) begin
          tail[c]     <= '0;
          phase[c]    <= 1'b1;
          waiters[c]  <= 1'b0;
          inflight[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      full_q <= '0;
    end else begin
      for (int c = 0; c < NQ; c++) begin
        full_q[c] <= (ring_next(tail[c], qstate.cq_size[c]) == qstate.cq_head[c]);
      end
    end
  end

  assign qstate.cq_tail  = tail;
  assign qstate.cq_phase = phase;

  // OUTCOME AND BASE FIFOS
  outcome_t [OutDepth-1:0] out_fifo;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic [$clog2(OutDepth)-1:0] out_rd;
  logic [$clog2(OutDepth)-1:0] out_wr;
  base_t [BaseDepth-1:0] base_fifo;
  logic [$clog2(BaseDepth+1)-1:0] base_count;
  logic [$clog2(BaseDepth)-1:0] base_rd;
  logic [$clog2(BaseDepth)-1:0] base_wr;
  outcome_t out_head;
  base_t base_head;
  logic w_pop;

  assign out_room  = int'(out_count) < OutDepth;
  assign out_head  = out_fifo[out_rd];
  assign base_head = base_fifo[base_rd];
  assign base_pop  = w_pop;

  always_ff @(posedge clk) begin
    if (s2_advance) begin
      out_fifo[out_wr].take  <= s2_take;
      out_fifo[out_wr].req   <= s2.req;
      out_fifo[out_wr].cq    <= s2.cq;
      out_fifo[out_wr].tail  <= s2_tail;
      out_fifo[out_wr].phase <= s2_phase;
    end
    if (cq_base.rsp_valid) begin
      base_fifo[base_wr].page <= cq_base.rsp_base[HADDR_W-1:12];
      base_fifo[base_wr].upper_inc <= cq_base.rsp_base[HADDR_W-1:20] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      out_count  <= '0;
      out_rd     <= '0;
      out_wr     <= '0;
      base_count <= '0;
      base_rd    <= '0;
      base_wr    <= '0;
    end else begin
      out_count <= out_count + $bits(out_count)'(s2_advance) - $bits(out_count)'(w_pop);
      if (s2_advance) begin
        out_wr <= out_wr + 1'b1;
      end
      if (w_pop) begin
        out_rd <= out_rd + 1'b1;
      end
      base_count <= base_count + $bits(base_count)'(cq_base.rsp_valid) - $bits(base_count)'(w_pop);
      if (cq_base.rsp_valid) begin
        base_wr <= base_wr + 1'b1;
      end
      if (w_pop) begin
        base_rd <= base_rd + 1'b1;
      end
    end
  end

  // CQE WRITE
  logic [$clog2(IrqDepth+1)-1:0] irq_count;
  logic cqe_accept;
  logic cqe_free;
  logic irq_room;
  logic [CtxW-1:0] cqe_ctx;
  logic [QID_W-1:0] cqe_sqid;
  logic [CqW-1:0] cqe_cq;

  assign cqe_accept = cqe_wr.valid && cqe_wr.ready;
  assign cqe_free = !cqe_wr.valid || cqe_accept;
  assign irq_room = (int'(irq_count) + (cqe_wr.valid ? 1 : 0)) < IrqDepth;
  assign w_pop = (out_count != '0) && (base_count != '0)
      && (!out_head.take || (cqe_free && irq_room));

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      cqe_wr.valid <= 1'b0;
    end else if (w_pop && out_head.take) begin
      cqe_wr.valid <= 1'b1;
    end else if (cqe_accept) begin
      cqe_wr.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_pop && out_head.take) begin
      logic [8:0] page_low;
      unv_cqe_t cqe;
      page_low = {1'b0, base_head.page[19:12]} + {1'b0, out_head.tail[15:8]};
      cqe_wr.addr <= {
        page_low[8] ? base_head.upper_inc : base_head.page[HADDR_W-1:20],
        page_low[7:0],
        out_head.tail[7:0],
        4'h0
      };
      cqe.status = out_head.req.status;
      cqe.phase = out_head.phase;
      cqe.cid = out_head.req.cid;
      cqe.sqid = 16'(out_head.req.sqid);
      cqe.sqhd = (int'(out_head.req.sqid) < NQ) ? qstate.sq_head[out_head.req.sqid] : '0;
      cqe.dw1 = out_head.req.dw1;
      cqe.dw0 = out_head.req.dw0;
      cqe_wr.data <= cqe_bits(cqe);
      cqe_wr.len <= CqeBytes;
      cqe_ctx <= out_head.req.ctx[CtxW-1:0];
      cqe_sqid <= out_head.req.sqid;
      cqe_cq <= out_head.cq;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      cplreq.done_valid <= 1'b0;
      cplreq.done_ctx   <= '0;
    end else begin
      cplreq.done_valid <= cqe_accept;
      cplreq.done_ctx   <= CTX_W'(cqe_ctx);
    end
  end

  // INTERRUPT EVENTS
  irq_t [IrqDepth-1:0] irq_fifo;
  logic [$clog2(IrqDepth)-1:0] irq_rd;
  logic [$clog2(IrqDepth)-1:0] irq_wr;
  logic irq_pop;

  assign irq_pop = irqev.valid && irqev.ready;
  assign irqev.valid = (irq_count != '0);
  assign irqev.cqid = irq_fifo[irq_rd].cqid;
  assign irqev.vector = irq_fifo[irq_rd].vector;
  assign irqev.ien = irq_fifo[irq_rd].ien;

  always_ff @(posedge clk) begin
    if (cqe_accept) begin
      irq_fifo[irq_wr].cqid   <= QID_W'(cqe_cq);
      irq_fifo[irq_wr].vector <= qstate.cq_vector[cqe_cq];
      irq_fifo[irq_wr].ien    <= qstate.cq_ien[cqe_cq];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      irq_count <= '0;
      irq_rd    <= '0;
      irq_wr    <= '0;
    end else begin
      irq_count <= irq_count + $bits(irq_count)'(cqe_accept) - $bits(irq_count)'(irq_pop);
      if (cqe_accept) begin
        irq_wr <= irq_wr + 1'b1;
      end
      if (irq_pop) begin
        irq_rd <= irq_rd + 1'b1;
      end
    end
  end

  // CREDITS AND BUSY COUNTS
  // A slot taken lowers the pending count one cycle late, so it meets the free count
  // computed from the advanced tail in the same cycle and the credit never jumps up.
  ptr_t [ NQ-1:0] pending;
  ptr_t [ NQ-1:0] free_q;
  ptr_t [ NQ-1:0] credit_q;
  ptr_t [ NQ-1:0] busy;
  logic           take_q;
  logic [CqW-1:0] take_cq_q;
  logic [CqW-1:0] grant_cq;

  assign grant_cq = (int'(qstate.grant_sqid) < NQ) ? cq_index(
      qstate.sq_cqid[qstate.grant_sqid]
  ) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      take_q <= 1'b0;
      take_cq_q <= '0;
    end else begin
      take_q <= s2_advance && s2_take;
      take_cq_q <= s2.cq;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      pending  <= '0;
      free_q   <= '0;
      credit_q <= '0;
      busy     <= '0;
    end else begin
      for (int c = 0; c < NQ; c++) begin
        ptr_t add;
        ptr_t sub;
        add = (qstate.grant_valid && (int'(grant_cq) == c)) ? qstate.grant_count : '0;
        sub = (take_q && (int'(take_cq_q) == c)) ? ptr_t'(1) : '0;
        pending[c] <= pending[c] + add - sub;

        if (qstate.cq_head[c] > tail[c]) begin
          free_q[c] <= qstate.cq_head[c] - tail[c] - ptr_t'(1);
        end else begin
          free_q[c] <= qstate.cq_head[c] + qstate.cq_size[c] - tail[c];
        end

        credit_q[c] <= (free_q[c] > pending[c]) ? free_q[c] - pending[c] : '0;
      end

      for (int s = 0; s < NQ; s++) begin
        ptr_t add;
        ptr_t sub;
        add = (qstate.grant_valid && (int'(qstate.grant_sqid) == s)) ? qstate.grant_count : '0;
        sub = (cqe_accept && (int'(cqe_sqid) == s)) ? ptr_t'(1) : '0;
        busy[s] <= busy[s] + add - sub;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NQ; s++) begin
      qstate.sq_busy[s] = (busy[s] != '0);
    end
  end

  assign qstate.cq_credit = credit_q;

endmodule
